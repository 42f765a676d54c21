"""Pass and fail counts of a model check"""


class Tally:
    def __init__(self, name):
        self.name = name
        self.passed = 0
        self.failed = 0

    def check(self, condition, label, detail=""):
        if condition:
            self.passed += 1
            return True
        self.failed += 1
        if self.failed <= 20:
            print(f"{self.name}: MISMATCH {label}{': ' + detail if detail else ''}", flush=True)
        return False
