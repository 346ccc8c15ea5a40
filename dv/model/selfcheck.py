"""Named checks of the model self-tests"""


class Checks:
    """Print each check as it runs and give the test's verdict at the end."""

    def __init__(self, width):
        self.width = width
        self.failures = []

    def __call__(self, name, condition, detail=""):
        print("%-*s %s %s" % (self.width, name, "ok" if condition else "FAIL", detail),
              flush=True)
        if not condition:
            self.failures.append(name)

    def verdict(self):
        """Print TEST PASSED or the failed checks and TEST FAILED, and return the exit code."""
        if self.failures:
            print("%d checks failed: %s" % (len(self.failures), ", ".join(self.failures)))
            print("TEST FAILED")
            return 1
        print("TEST PASSED")
        return 0
