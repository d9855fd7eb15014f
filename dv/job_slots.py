"""Job slots shared with make. Under make -jN the steps of one make call run
side by side, and each script takes a slot of make's job server for every
parallel job, so that all steps together never run more than N jobs."""

import itertools
import os
import re
import select
import sys
import threading


def job_server():
    """Descriptor of make's job server fifo (make 4.4 and later), or None
    outside one. The older pipe form reaches only recursive recipes, so a
    script started by a plain recipe never sees it."""
    flags = os.environ.get("MAKEFLAGS", "")
    found = re.findall(r"--jobserver-auth=fifo:(\S+)", flags)
    if not found:
        return None
    try:
        return os.open(found[-1], os.O_RDWR | os.O_NONBLOCK)
    except OSError as error:
        print(f"note: make's job server cannot be opened ({error}), so only the job limit "
              f"of this script applies", file=sys.stderr, flush=True)
        return None


class JobSlots:
    """At most cap jobs at a time. Outside make's job server that is all. Under
    it, a job runs on the slot that make gave this process when that slot is
    free, or else on a token read from the job server, which goes back when
    the job ends."""

    def __init__(self, cap):
        self.workers = max(1, cap)
        self.cap = threading.Semaphore(self.workers)
        self.lock = threading.Lock()
        self.own_free = True
        self.server = job_server()

    def take(self):
        self.cap.acquire()
        try:
            while True:
                with self.lock:
                    if self.own_free or self.server is None:
                        self.own_free = False
                        return None
                # another client may empty the fifo between select and read
                try:
                    token = os.read(self.server, 1)
                except BlockingIOError:
                    select.select([self.server], [], [], 0.2)
                    continue
                if not token:
                    raise RuntimeError("make's job server was closed")
                return token
        except BaseException:
            self.cap.release()
            raise

    def give(self, token):
        if token is None:
            with self.lock:
                self.own_free = True
        else:
            os.write(self.server, token)
        self.cap.release()

    def map(self, function, items, done=None):
        """Results of function over items, on as many threads as the cap. A
        thread takes a slot before it takes the next item, so the items start
        in their order however the slots come back. done(item, result) is
        called as each item ends, one call at a time."""
        items = list(items)
        results = [None] * len(items)
        errors = []
        order = itertools.count()
        report = threading.Lock()

        def work():
            while not errors:
                token = self.take()
                try:
                    with self.lock:
                        index = next(order)
                    if index >= len(items):
                        return
                    results[index] = function(items[index])
                    if done is not None:
                        with report:
                            done(items[index], results[index])
                except BaseException as error:
                    errors.append(error)
                    return
                finally:
                    self.give(token)

        threads = [threading.Thread(target=work) for _ in range(min(self.workers, len(items)))]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()
        if errors:
            raise errors[0]
        return results
