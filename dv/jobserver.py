"""Job slots of the runners, shared with make's jobserver when make -j starts them."""

import os
import queue
import re
import resource
import select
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
        self.polled = False
        self.own_free = True
        self.lock = threading.Lock()
        match = re.search(r"--jobserver-auth=(\S+)", os.environ.get("MAKEFLAGS", ""))
        if match:
            self._open(match.group(1))

    def _open(self, auth):
        if auth.startswith("fifo:"):
            # Our own open of the fifo, so it alone reads without blocking
            fd = os.open(auth.removeprefix("fifo:"), os.O_RDWR | os.O_NONBLOCK)
            self.read_fd = self.write_fd = fd
            self.polled = True
            return
        # The pipe form reaches only commands that make starts as recursive
        try:
            read_fd, write_fd = (int(fd) for fd in auth.split(","))
            if all(stat.S_ISFIFO(os.fstat(fd).st_mode) for fd in (read_fd, write_fd)):
                self.read_fd, self.write_fd = read_fd, write_fd
        except (ValueError, OSError):
            pass

    @property
    def shared(self):
        return self.read_fd is not None

    def _take_own(self):
        with self.lock:
            if self.own_free:
                self.own_free = False
                return True
        return False

    def acquire(self):
        """None for the runner's own slot or without make, else make's token."""
        if not self.shared or self._take_own():
            return None
        if not self.polled:
            return os.read(self.read_fd, 1)

        # Wait for a token, or for the own slot to come free
        while True:
            ready, _, _ = select.select([self.read_fd], [], [], 0.2)
            if ready:
                try:
                    token = os.read(self.read_fd, 1)
                    if token:
                        return token
                except BlockingIOError:
                    pass
            if self._take_own():
                return None

    def release(self, token):
        if not self.shared:
            return
        if token is None:
            with self.lock:
                self.own_free = True
        else:
            os.write(self.write_fd, token)

    def run_all(self, jobs, after=None):
        """Yields the result of every job, a function and its arguments, as each ends.

        The jobs start strictly in the order given, each once it holds a slot, so the
        longest can be put first. A job whose position is a key of `after` waits until
        the job at the position given there has ended, and the jobs behind it may start
        meanwhile. A waiting job holds no slot. An exception in a job is raised here."""
        items = list(jobs)
        after = after or {}
        results = queue.Queue()
        start_lock = threading.Lock()
        state = threading.Condition()
        started = [False] * len(items)
        ended = [False] * len(items)

        def first_ready():
            for index, done in enumerate(started):
                if not done and (index not in after or ended[after[index]]):
                    return index
            return None

        def take():
            """Position of the next job to start, with its token, or None when all started."""
            with start_lock:
                while True:
                    with state:
                        if all(started):
                            return None
                    token = self.acquire()
                    with state:
                        index = first_ready()
                        if index is not None:
                            started[index] = True
                            return index, token
                        self.release(token)
                        state.wait()

        def worker():
            while True:
                taken = take()
                if taken is None:
                    return
                index, token = taken
                item = items[index]
                try:
                    results.put((True, item[0](*item[1:])))
                except BaseException as error:
                    results.put((False, error))
                finally:
                    self.release(token)
                    with state:
                        ended[index] = True
                        state.notify_all()

        for _ in range(min(self.jobs, len(items))):
            threading.Thread(target=worker, daemon=True).start()
        for _ in items:
            ok, value = results.get()
            if not ok:
                raise value
            yield value
