"""Pass and fail lines of the model tests, with a summary line at the end."""

import pathlib


class Checker:
    def __init__(self):
        self.lines = []
        self.failed = 0

    def check(self, ok, text):
        self.lines.append(("PASS " if ok else "FAIL ") + text)
        print(self.lines[-1], flush=True)
        if not ok:
            self.failed += 1

    def write(self, name):
        summary = "all checks passed" if self.failed == 0 else f"{self.failed} checks failed"
        pathlib.Path(name).write_text("\n".join(self.lines + [summary]) + "\n")
