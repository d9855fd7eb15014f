#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants/mutants.tsv, keeping every row already drawn."""

import hashlib
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = "dv/mutants/mutants.tsv"
RESULTS = "dv/mutants/results.tsv"
SEED = 1
COLUMNS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test"]
HEADER = [
    "# deliberate test bugs: each row is planted in a copy of the RTL for mutation testing,",
    "# never in the product; rows are found by file and old text, the line number is a hint",
]

# rows per unit and how many of them are control lines: 15 of the first 30,
# and a later unit draws 4 lines, half of them control
SHARE = {"admin": (5, 3), "prp_sgl": (5, 2), "ctrl": (4, 2), "dma": (4, 2),
         "cq": (4, 2), "arb": (4, 2), "decode": (4, 2), "fdp": (4, 2),
         "hmb": (4, 2), "pi": (4, 2)}

ID = r"[A-Za-z_][\w.]*(?:\[[^\]]*\])*"
LEFT = r"(?<=[\w)\]'])\s*"
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("lt-to-le", r"(?<![<\-|])<(?![<=])", "<="),
    ("le-to-lt", r"(?<![<])<=", "<"),
    ("gt-to-ge", r"(?<![>\-=])>(?![>=])", ">="),
    ("ge-to-gt", r"(?<![>])>=", ">"),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("plus-one-to-minus-one", r"\+(\s*(?:\d*'[dbh])?1\b)", r"-\1"),
    ("minus-one-to-plus-one", LEFT + r"-(\s*(?:\d*'[dbh])?1\b)", r" +\1"),
    ("invert-if", None, None),
    ("drop-not", r"!(?!=)\s*", ""),
    ("drop-invert", r"~\s*", ""),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-or-term", LEFT + r"\|(?![|=\->])\s*~?" + ID, ""),
    ("drop-and-term", LEFT + r"&(?![&=])\s*~?" + ID, ""),
    ("plus-to-minus", LEFT + r"\+(?![+=:])", " -"),
    ("next-to-current", r"\b(\w+)_d\b", r"\1_q"),
]
COMPARISONS = {"lt-to-le", "le-to-lt", "gt-to-ge", "ge-to-gt"}
CONTROL_NAME = re.compile(r"valid|ready|state|count|enable|_en\b|busy|full|empty|req|ack|grant|"
                          r"pending|done|credit|stall|hit|sel", re.I)
SKIP = re.compile(r"^\s*(//|`|for\b|logic\b|input\b|output\b|parameter\b|localparam\b|typedef\b|"
                  r"import\b|module\b|function\b|package\b|initial\b|always)|\bassert\b|\bcover\b|"
                  r"\$(display|error|fatal|warning|info|finish)|if\s*\(\s*!\s*rst_ni\s*\)")
ASSIGN = re.compile(r"^\s*(assign\s+)?(" + ID + r")\s*(<=|=)(?!=)\s*(.*)$")
IF = re.compile(r"^\s*(?:end\s+)?(?:else\s+)?if\s*\((.*)\)\s*(begin)?\s*$")


def balanced(text):
    depth = 0
    for char in text:
        depth += {"(": 1, ")": -1}.get(char, 0)
        if depth < 0:
            return False
    return depth == 0


def cast(code, position):
    """True inside the width of a cast such as (W + 1)'(x), which is a size and not logic."""
    depth = 0
    for index in range(position, len(code)):
        depth += {"(": 1, ")": -1}.get(code[index], 0)
        if depth < 0:
            return code[index + 1:index + 2] == "'"
    return False


def mutate(text, names=()):
    """First operator of the list that applies to a line: (operator, new text) or None."""
    code = text.split("//", 1)[0].rstrip()
    assign = ASSIGN.match(code)
    condition = IF.match(code)
    start = assign.start(4) if assign else 0
    for name, pattern, replacement in OPERATORS:
        if name == "invert-if":
            if condition and balanced(condition.group(1)):
                inner = condition.group(1)
                return name, code.replace(f"({inner})", f"(!({inner}))", 1)
            continue
        if name in COMPARISONS and not (assign or condition or "<=" not in code):
            continue
        if name == "next-to-current" and not (assign and assign.group(3) == "<="):
            continue
        if name == "next-to-current":
            found = re.search(pattern, code[start:])
            if not found or found.group(1) + "_q" not in names:
                continue
        for match in re.compile(pattern).finditer(code, start):
            if code[:match.start()].count("[") > code[:match.start()].count("]") or cast(code, match.start()):
                continue
            new = code[:match.start()] + match.expand(replacement) + code[match.end():]
            if new.strip() != code.strip():
                return name, new
            break
    return None


def control(text):
    assign = ASSIGN.match(text)
    lhs, expression = (assign.group(2), assign.group(4)) if assign else ("", text)
    return bool(IF.match(text) or re.search(r"\bcase\b|\?|==|!=|&&|\|\||[<>]", expression)
                or CONTROL_NAME.search(lhs))


def candidates(unit):
    rows = []
    with open(os.path.join(ROOT, f"rtl/{unit}/{unit}.f")) as handle:
        files = [line.strip() for line in handle if line.strip().endswith(".sv")]
    for path in files:
        if path.endswith("_pkg.sv"):
            continue
        depth = 0
        macro = 0
        with open(os.path.join(ROOT, path)) as handle:
            lines = handle.read().splitlines()
        names = set(re.findall(r"\w+", "\n".join(lines)))
        for number, text in enumerate(lines, 1):
            if re.match(r"\s*`if", text):
                depth += 1
            if re.match(r"\s*`endif", text):
                depth -= 1
            if re.match(r"\s*`\w+\s*\(", text) or macro:
                macro += text.count("(") - text.count(")")
                continue
            if depth or SKIP.search(text) or not text.strip():
                continue
            found = mutate(text, names)
            if found and sum(1 for line in lines if line.strip() == text.strip()) == 1:
                rows.append({"unit": unit, "file": path, "line": str(number),
                             "kind": "control" if control(text.split("//", 1)[0]) else "data",
                             "operator": found[0], "old": text.strip(), "new": found[1].strip()})
    return rows


def shuffled(items, label):
    """Shuffle with shuf, fed a byte stream that depends only on the seed and the label."""
    stream = b"".join(hashlib.sha256(f"{SEED}:{label}:{block}".encode()).digest()
                      for block in range(8192))
    with tempfile.NamedTemporaryFile() as source:
        source.write(stream)
        source.flush()
        keys = [f"{row['file']}:{row['line']}" for row in items]
        output = subprocess.run(["shuf", f"--random-source={source.name}"], input="\n".join(keys) + "\n",
                                capture_output=True, text=True, check=True).stdout.split()
    order = {key: index for index, key in enumerate(output)}
    return sorted(items, key=lambda row: order[f"{row['file']}:{row['line']}"])


def tests_for(unit, path, text=""):
    """Test of the unit's list whose testbench is closest to the module of the file."""
    listing = os.path.join(ROOT, f"dv/unit/{unit}/tests.list")
    if not os.path.exists(listing):
        return "pending"
    tests = []
    with open(listing) as handle:
        for line in handle:
            words = line.split("#", 1)[0].split()
            if len(words) >= 3:
                tests.append((words[0], words[1]))
    sources = {}
    for name in os.listdir(os.path.join(ROOT, f"rtl/{unit}")) + os.listdir(os.path.join(ROOT, f"dv/unit/{unit}")):
        folder = "rtl" if name.startswith("hal_") else "dv/unit"
        if name.endswith(".sv"):
            with open(os.path.join(ROOT, folder, unit, name)) as handle:
                sources[name[:-3]] = set(re.findall(r"^\s*(hal_\w+)\s+(?:#|u_\w*|\w+\s*\()", handle.read(), re.M))

    def reach(module, seen):
        for child in sources.get(module, ()):
            if child not in seen:
                seen.add(child)
                reach(child, seen)
        return seen

    module = os.path.basename(path)[:-3]
    tops = sorted({top for _, top in tests if module in reach(top, set()) or top == "tb_" + module},
                  key=lambda top: (top != "tb_" + module, len(reach(top, set()))))
    if not tops:
        return "pending"
    names = [name for name, top in tests if top == tops[0]]
    words = set(re.findall(r"[a-z]+", text.lower()))
    return max(names, key=lambda name: (len(words & set(name.split("_")[1:])),
                                        bool(re.search(r"random|stress|traffic", name)),
                                        -names.index(name)))


def read_table(path):
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        lines = [line.rstrip("\n").split("\t") for line in handle if not line.startswith("#")]
    return [dict(zip(lines[0], line)) for line in lines[1:] if line != [""]]


def main():
    os.chdir(ROOT)
    rows = read_table(TABLE)
    with open(TABLE) if os.path.exists(TABLE) else open(os.devnull) as handle:
        removed = [line.rstrip("\n").split("\t")[1:] for line in handle if line.startswith("#removed")]
    no_build = {row["id"] for row in read_table(RESULTS) if row["status"] == "no-build"}
    kept = []
    for row in rows:
        with open(row["file"]) if os.path.exists(row["file"]) else open(os.devnull) as handle:
            present = any(line.strip() == row["old"] for line in handle)
        if row["id"] in no_build or not present:
            reason = "does not build" if present else "line is gone"
            print(f"removed row {row['id']}: {reason}")
            removed.append([row["id"], reason, row["file"], row["old"]])
            continue
        if row["test"] == "pending":
            row["test"] = tests_for(row["unit"], row["file"], row["old"])
        kept.append(row)
    taken = {(row["file"], row["old"]) for row in rows} | {(entry[2], entry[3]) for entry in removed}
    next_id = max([int(row["id"]) for row in rows] + [int(entry[0]) for entry in removed] + [0]) + 1
    for unit, (total, controls) in SHARE.items():
        pool = candidates(unit)
        for kind, want in (("control", controls), ("data", total - controls)):
            have = [row for row in kept if row["unit"] == unit and row["kind"] == kind]
            for row in shuffled([row for row in pool if row["kind"] == kind], f"{unit}:{kind}"):
                if len(have) >= want:
                    break
                if (row["file"], row["old"]) not in taken:
                    row.update(id=str(next_id), test=tests_for(unit, row["file"], row["old"]))
                    next_id += 1
                    kept.append(row)
                    have.append(row)
            if len(have) < want:
                sys.exit(f"draw: only {len(have)} {kind} lines for {unit}")
    kept.sort(key=lambda row: int(row["id"]))
    with open(TABLE, "w") as handle:
        handle.write("\n".join(HEADER) + "\n" + "\t".join(COLUMNS) + "\n")
        for row in kept:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
        for entry in removed:
            handle.write("\t".join(["#removed"] + entry) + "\n")
    print(f"{len(kept)} rows in {TABLE}")


if __name__ == "__main__":
    main()
