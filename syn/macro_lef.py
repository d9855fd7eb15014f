"""Copies macro LEF files with each obstructed layer blocked over the whole macro."""

import os
import re
import sys
import tempfile

# The register-file abstracts leave M4 open for 0.1 um inside the edges, between
# the pins and the ends of the macro's supply stripes. The router then puts vias
# on the pins whose metal reaches the stripes, and spacing and end-of-line faults
# pile up at every pin column. Blocking the whole outline, as the RAM abstracts
# do, keeps the way into each pin outside the macro.


def widen_obstructions(text):
    size = re.search(r"^\s*SIZE\s+([\d.]+)\s+BY\s+([\d.]+)\s*;", text, re.M)
    if size is None:
        raise ValueError("no SIZE statement")
    outline = f"    RECT 0 0 {size.group(1)} {size.group(2)} ;"
    lines = []
    inside = False
    found = False
    for line in text.splitlines():
        words = line.split()
        if not inside:
            lines.append(line)
            if words[:1] == ["OBS"]:
                inside = True
                found = True
            continue
        if words[:1] == ["END"]:
            inside = False
            lines.append(line)
        elif words[:1] == ["LAYER"]:
            lines.append(line)
            lines.append(outline)
        elif words[:1] not in (["RECT"], ["POLYGON"]) and words:
            raise ValueError(f"unexpected obstruction statement: {line.strip()}")
    if not found:
        raise ValueError("no OBS section")
    return "\n".join(lines) + "\n"


def main():
    if len(sys.argv) < 3:
        print("usage: macro_lef.py OUTPUT_DIR LEF...", file=sys.stderr)
        return 2
    folder = sys.argv[1]
    os.makedirs(folder, exist_ok=True)
    written = []
    for source in sys.argv[2:]:
        with open(source) as handle:
            try:
                text = widen_obstructions(handle.read())
            except ValueError as error:
                print(f"macro_lef.py: {source}: {error}", file=sys.stderr)
                return 1
        target = os.path.join(folder, os.path.basename(source))
        # written under a temporary name, so that units laid out at once never read half a file
        descriptor, temporary = tempfile.mkstemp(dir=folder, suffix=".lef")
        with os.fdopen(descriptor, "w") as handle:
            handle.write(text)
        os.chmod(temporary, 0o644)
        os.replace(temporary, target)
        written.append(target)
    print(" ".join(written))
    return 0


if __name__ == "__main__":
    sys.exit(main())
