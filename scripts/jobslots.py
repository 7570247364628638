"""Job slots shared with make's jobserver, and the CPU time of each job."""

import atexit
import os
import re
import select
import signal
import subprocess
import sys
import threading
import time

AUTH = re.compile(r"--jobserver-(?:auth|fds)=(\S+)")


class Slots:
    """Slots from make's jobserver when make passed one to this process, else a count of jobs.

    Under make -jN each slot is a token read from the jobserver and written back when its job
    ends, plus the one slot that make gave this process. GNU make 4.4 names a pipe that every
    recipe can open. An older make passes two file descriptors only to recipes marked recursive,
    and elsewhere the script runs one job at a time."""

    def __init__(self, jobs):
        self.jobs = max(1, jobs)
        self.lock = threading.Lock()
        self.own_free = True
        self.fds = None
        self.pass_fds = ()
        self.fifo = None
        flags = os.environ.get("MAKEFLAGS", "")
        match = AUTH.findall(flags)
        if match:
            self.fds = self.open_jobserver(match[-1])
            if self.fds is None:
                print("jobslots: make's jobserver is not open to this process, so jobs run one at a time",
                      flush=True)
                self.jobs = 1
        # A second slot is only ever asked for after the own slot is taken, so wake the waiting
        # reader when the own slot comes back.
        self.wake_read, self.wake_write = os.pipe()
        os.set_blocking(self.wake_read, False)
        os.set_blocking(self.wake_write, False)
        self.limit = threading.Semaphore(self.jobs)

    def open_jobserver(self, auth):
        if auth.startswith("fifo:"):
            try:
                fd = os.open(auth[len("fifo:"):], os.O_RDWR | os.O_NONBLOCK)
            except OSError:
                return None
            self.fifo = fd
            return fd, fd
        try:
            read_fd, write_fd = (int(value) for value in auth.split(","))
            os.fstat(read_fd)
            os.fstat(write_fd)
        except (ValueError, OSError):
            return None
        # The pipe is shared with make and its other children, so it stays blocking.
        self.pass_fds = (read_fd, write_fd)
        return read_fd, write_fd

    @property
    def shared(self):
        return self.fds is not None

    def acquire(self, count=1):
        """Wait for count slots and return them, to be handed back to release()."""
        self.limit.acquire()
        tokens = []
        while len(tokens) < count:
            tokens.append(self.take_one())
        return tokens

    def take_more(self, count):
        return [self.take_one() for _ in range(count)]

    def take_one(self):
        while True:
            with self.lock:
                if self.own_free:
                    self.own_free = False
                    return None
            if self.fds is None:
                # Without a jobserver the count alone limits the jobs, and the own slot is
                # the only token, so every job may go.
                return b""
            ready, _, _ = select.select([self.fds[0], self.wake_read], [], [])
            if self.wake_read in ready:
                try:
                    os.read(self.wake_read, 64)
                except BlockingIOError:
                    pass
                continue
            try:
                token = os.read(self.fds[0], 1)
            except BlockingIOError:
                continue
            if token:
                return token

    def release(self, tokens):
        for token in tokens:
            if token is None:
                with self.lock:
                    self.own_free = True
                try:
                    os.write(self.wake_write, b"x")
                except BlockingIOError:
                    pass
            elif token:
                os.write(self.fds[1], token)
        self.limit.release()


class Pool:
    """Runs jobs in the order given, each once it holds its slots, on threads."""

    def __init__(self, slots):
        self.slots = slots
        self.done = threading.Condition()

    def run(self, jobs):
        """Yields (argument, result) as jobs end.

        jobs: (slots, function, argument) or (slots, function, argument, event) in start order.
        A job with an event starts only once the event is set, and the jobs after it may pass it."""
        finished = []
        pending = len(jobs)

        def work(tokens, function, argument):
            try:
                result = function(argument)
            except BaseException as error:  # handed to the caller's thread
                result = error
            finally:
                self.slots.release(tokens)
            with self.done:
                finished.append((argument, result))
                self.done.notify()

        def ready(job):
            return len(job) < 4 or job[3] is None or job[3].is_set()

        def dispatch():
            waiting = list(jobs)
            while waiting:
                if not any(ready(job) for job in waiting):
                    time.sleep(0.5)
                    continue
                weight = next(job for job in waiting if ready(job))[0]
                tokens = self.slots.acquire(weight)
                job = next(job for job in waiting if ready(job))
                while job[0] > len(tokens):
                    tokens += self.slots.take_more(job[0] - len(tokens))
                waiting.remove(job)
                thread = threading.Thread(target=work, args=(tokens, job[1], job[2]), daemon=True)
                thread.start()

        dispatcher = threading.Thread(target=dispatch, daemon=True)
        dispatcher.start()
        while pending:
            with self.done:
                while not finished:
                    self.done.wait()
                argument, result = finished.pop(0)
            pending -= 1
            if isinstance(result, BaseException):
                raise result
            yield argument, result


# Each job runs in its own process group, so a time-out ends its whole tree. The groups still
# running when the script stops go with it.
LIVE = set()


def stop_live():
    for group in list(LIVE):
        try:
            os.killpg(group, signal.SIGKILL)
        except ProcessLookupError:
            pass


def stop_on_signal(number, _):
    raise SystemExit(128 + number)


atexit.register(stop_live)
for number in (signal.SIGTERM, signal.SIGINT, signal.SIGHUP):
    signal.signal(number, stop_on_signal)


def run(command, timeout=None, **options):
    """subprocess.run with the user and system CPU seconds of the process and its children.

    Returns (CompletedProcess or None on a time-out, CPU seconds, wall seconds)."""
    start = time.monotonic()
    # A process group of its own, in the same session, so the job keeps the scheduler's share of
    # the run that started it.
    group = {"process_group": 0} if sys.version_info >= (3, 11) else {"preexec_fn": os.setpgrp}
    process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.PIPE, text=True,
                               **group, **options)
    LIVE.add(process.pid)
    output = {}

    def drain(name, stream):
        output[name] = stream.read()

    readers = [threading.Thread(target=drain, args=(name, stream), daemon=True)
               for name, stream in (("stdout", process.stdout), ("stderr", process.stderr))]
    for reader in readers:
        reader.start()
    timer = None
    expired = threading.Event()
    if timeout:
        # The whole process group goes, so no compiler or solver outlives its job.
        def stop():
            expired.set()
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass
        timer = threading.Timer(timeout, stop)
        timer.start()
    _, status, usage = os.wait4(process.pid, 0)
    LIVE.discard(process.pid)
    if timer:
        timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    for reader in readers:
        reader.join()
    cpu = usage.ru_utime + usage.ru_stime
    wall = time.monotonic() - start
    if expired.is_set():
        return None, cpu, wall
    result = subprocess.CompletedProcess(command, process.returncode, output["stdout"], output["stderr"])
    return result, cpu, wall


def read_expected(path):
    """Expected CPU seconds by job name from a table of name and seconds; missing file, empty."""
    expected = {}
    if path and os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                words = line.split("\t")
                if len(words) >= 2 and not line.startswith("#"):
                    try:
                        expected[words[0]] = float(words[1])
                    except ValueError:
                        pass
    return expected


def write_measured(path, measured):
    """CPU and wall seconds by job name, merged over the jobs already recorded in path."""
    rows = {}
    if os.path.exists(path):
        with open(path) as handle:
            rows = dict(line.rstrip("\n").split("\t", 1) for line in handle if "\t" in line)
    rows.update({key: f"{cpu:.1f}\t{wall:.1f}" for key, (cpu, wall) in measured.items()})
    os.makedirs(os.path.dirname(os.path.abspath(path)), exist_ok=True)
    with open(path, "w") as handle:
        handle.writelines(f"{key}\t{value}\n" for key, value in sorted(rows.items()))


def write_total(folder, job, seconds):
    """The CPU seconds of a whole job in this run, which make ci prints beside its wall time."""
    os.makedirs(os.path.join(folder, "cpu"), exist_ok=True)
    with open(os.path.join(folder, "cpu", job), "w") as handle:
        handle.write(f"{seconds:.0f}\n")
