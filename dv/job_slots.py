"""Job slots shared by the runners of one CI run."""

import os
import queue
import signal
import subprocess
import threading

DURATIONS = os.path.join(os.path.dirname(os.path.abspath(__file__)), "durations.tsv")


class Slots:
    """Slots come from the pipe named by JOB_POOL when it is set, so that every runner of a CI run
    draws from one pool, and from a local count of jobs otherwise."""

    def __init__(self, jobs):
        path = os.environ.get("JOB_POOL")
        self.shared = bool(path)
        if self.shared:
            self.pipe = os.open(path, os.O_RDWR)
            self.spare = os.open(path, os.O_RDWR | os.O_NONBLOCK)
        else:
            self.count = threading.Semaphore(max(1, jobs))

    def take(self):
        if self.shared:
            return os.read(self.pipe, 1)
        self.count.acquire()
        return b"+"

    def try_take(self):
        """Take a free slot without waiting, or return None."""
        if self.shared:
            try:
                return os.read(self.spare, 1) or None
            except BlockingIOError:
                return None
        return b"+" if self.count.acquire(blocking=False) else None

    def give(self, token):
        if self.shared:
            os.write(self.pipe, token)
        else:
            self.count.release()


def read_durations(path=DURATIONS):
    """Last known seconds of each step, by step name."""
    seconds = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                words = line.split("#", 1)[0].split()
                if len(words) == 2:
                    seconds[words[0]] = float(words[1])
    return seconds


def run_measured(command, log, timeout, cwd=None):
    """Run a command with its output in an open log; return its exit code, or 'timeout' after
    the whole process group is killed, and its CPU seconds, user and system."""
    proc = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, cwd=cwd,
                            start_new_session=True)
    expired = []

    def kill():
        expired.append(True)
        try:
            os.killpg(proc.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    timer = threading.Timer(timeout, kill)
    timer.start()
    _, status, usage = os.wait4(proc.pid, 0)
    timer.cancel()
    proc.returncode = os.waitstatus_to_exitcode(status)
    code = "timeout" if expired else proc.returncode
    return code, usage.ru_utime + usage.ru_stime


def run_ordered(slots, jobs, function):
    """Start function(job) for each job in the given order, each once it holds a slot, and yield
    the results in the order they end."""
    ended = queue.Queue()

    def one(job, token):
        try:
            ended.put((True, function(job)))
        except BaseException as error:
            ended.put((False, error))
        finally:
            slots.give(token)

    def feed():
        for job in jobs:
            token = slots.take()
            threading.Thread(target=one, args=(job, token)).start()

    threading.Thread(target=feed, daemon=True).start()
    for _ in jobs:
        ok, result = ended.get()
        if not ok:
            raise result
        yield result


def held(slots, function):
    """Wrap function so that each call holds a slot while it runs."""
    def call(item):
        token = slots.take()
        try:
            return function(item)
        finally:
            slots.give(token)
    return call
