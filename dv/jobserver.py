"""Job slots of the runners, shared with make's jobserver when make -j starts them."""

import os
import re
import resource
import stat
import threading

# Variables that would hand make's jobserver on to a job's own processes
MAKE_VARIABLES = ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")


def job_environment(extra=None):
    """Environment of a job's processes, which take exactly the slot their job holds."""
    env = {key: value for key, value in os.environ.items() if key not in MAKE_VARIABLES}
    env.update(extra or {})
    return env


def children_cpu():
    """CPU seconds of every finished child process so far."""
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


class JobSlots:
    """At most `jobs` jobs at once, and under make -j only as many as make has slots free.

    The runner was started in a slot of its own, so one job at a time runs in that
    slot and every other job first takes a token from make. A token goes back when
    its job ends, whatever the job's result."""

    def __init__(self, jobs):
        self.jobs = max(1, jobs)
        self.read_fd = None
        self.write_fd = None
        self.own_free = True
        self.lock = threading.Lock()
        match = re.search(r"--jobserver-auth=(\S+)", os.environ.get("MAKEFLAGS", ""))
        if match:
            self._open(match.group(1))

    def _open(self, auth):
        if auth.startswith("fifo:"):
            self.read_fd = self.write_fd = os.open(auth.removeprefix("fifo:"), os.O_RDWR)
            return
        # The pipe form reaches only commands that make starts as recursive
        fds = auth.split(",")
        try:
            read_fd, write_fd = (int(fd) for fd in fds)
            if all(stat.S_ISFIFO(os.fstat(fd).st_mode) for fd in (read_fd, write_fd)):
                self.read_fd, self.write_fd = read_fd, write_fd
        except (ValueError, OSError):
            pass

    @property
    def shared(self):
        return self.read_fd is not None

    def acquire(self):
        """None for the runner's own slot, or make's token; without make, the pool alone
        sets the count."""
        if not self.shared:
            return None
        with self.lock:
            if self.own_free:
                self.own_free = False
                return None
        return os.read(self.read_fd, 1)

    def release(self, token):
        if not self.shared:
            return
        if token is None:
            with self.lock:
                self.own_free = True
        else:
            os.write(self.write_fd, token)

    def run(self, function, *args):
        """Runs one job in a slot; called from a pool of self.jobs threads."""
        token = self.acquire()
        try:
            return function(*args)
        finally:
            self.release(token)
