# =============================================================================
# common.py
# Cycle counting, pacing and result helpers
# =============================================================================

import json
import os

from cocotb.utils import get_sim_time

CLOCK_PS = 12500


def now():
    return get_sim_time("ps") // CLOCK_PS


def value(signal):
    return int(signal.value)


class Pacer:
    """Random ready or valid pattern: busy is the chance of a stall cycle."""

    def __init__(self, rng, busy=0.0, burst=1):
        self.rng = rng
        self.busy = busy
        self.burst = burst
        self.hold = 0

    def go(self):
        if self.hold > 0:
            self.hold -= 1
            return False
        if self.busy > 0.0 and self.rng.random() < self.busy:
            self.hold = self.rng.randint(0, self.burst - 1)
            return False
        return True


def pause_generator(rng, busy):
    while True:
        yield busy > 0.0 and rng.random() < busy


class Checker:
    """Collects failed checks so that a test reports all of them at the end."""

    def __init__(self, log):
        self.log = log
        self.errors = []
        self.count = 0

    def expect(self, condition, message):
        self.count += 1
        if not condition:
            self.errors.append(message)
            if len(self.errors) <= 50:
                self.log.error("check failed: %s", message)
        return condition

    def equal(self, seen, expected, message):
        return self.expect(seen == expected, f"{message}: expected {expected!r}, seen {seen!r}")

    def final(self, minimum_checks=1):
        self.log.info("%d checks ran, %d failed", self.count, len(self.errors))
        assert self.count >= minimum_checks, f"only {self.count} checks ran"
        if self.errors:
            shown = "\n  ".join(self.errors[:20])
            raise AssertionError(f"{len(self.errors)} of {self.count} checks failed:\n  {shown}")


def metric(name, value, unit="", kind="max"):
    path = os.environ.get("SND_METRICS")
    if not path:
        return
    with open(path, "a") as handle:
        handle.write(json.dumps({"name": name, "value": value, "unit": unit, "kind": kind}) + "\n")
