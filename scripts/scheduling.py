"""Job slots and run order for the suites."""

import os
import re
import threading

# Kinds of target, slowest first, to order a run before any durations were recorded
SLOW_FIRST = [r"noise-floor", r"product-case-.*", r"pps-two-chips", r"unit-(demod|tone|synth|track)",
              r"cases-.*", r"unit-.*", r"model-test", r"monitor-switch", r"glitch-target"]


def server_fifo():
    """Path of the job server's FIFO that a calling make passed down, if any."""
    match = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
    return match.group(1) if match else None


def default_jobs():
    """Under a job server the tokens limit the jobs, so allow one a core."""
    cores = os.cpu_count() or 2
    return cores if server_fifo() else max(1, cores // 2)


class JobSlots:
    """Hand out one slot per running job, at most jobs at once.

    Under a calling make's job server this process holds one slot already, and every further job
    takes a token from the server and gives it back when it ends.
    """

    def __init__(self, jobs):
        self.limit = threading.BoundedSemaphore(jobs)
        self.lock = threading.Lock()
        self.own_free = True
        self.fd = None
        path = server_fifo()
        if path:
            try:
                self.fd = os.open(path, os.O_RDWR)
            except OSError:
                self.fd = None

    def acquire(self):
        with self.lock:
            if self.own_free:
                self.own_free = False
                return None
        if self.fd is None:
            return None
        return os.read(self.fd, 1)

    def release(self, token):
        if token is None:
            with self.lock:
                self.own_free = True
        elif self.fd is not None:
            os.write(self.fd, token)

    def run(self, function, *args):
        """Call function(*args) while holding a slot."""
        with self.limit:
            token = self.acquire()
            try:
                return function(*args)
            finally:
                self.release(token)


def load_durations(path):
    """Seconds per target from an earlier run, if recorded."""
    durations = {}
    if path and path.exists():
        for line in path.read_text().splitlines():
            target, _, seconds = line.partition("\t")
            try:
                durations[target] = float(seconds)
            except ValueError:
                continue
    return durations


def save_durations(path, seconds):
    """Merge this run's seconds per target into the record."""
    durations = load_durations(path)
    durations.update(seconds)
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text("".join(f"{target}\t{value:.1f}\n" for target, value in sorted(durations.items())))


def slowest_first(targets, durations, key=lambda target: target):
    """Order targets by recorded duration, or by kind where none was recorded."""
    def rank(item):
        target = key(item)
        if target in durations:
            return (0, -durations[target])
        for index, pattern in enumerate(SLOW_FIRST):
            if re.fullmatch(pattern, target):
                return (1, index)
        return (1, len(SLOW_FIRST))
    return sorted(targets, key=rank)
