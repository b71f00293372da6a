"""Job slots shared by the runners of one CI run."""

import heapq
import itertools
import os
import queue
import signal
import subprocess
import sys
import threading
import time

DURATIONS = os.path.join(os.path.dirname(os.path.abspath(__file__)), "durations.tsv")


class Slots:
    """Slots come from the pipe named by JOB_POOL when it is set, so that every runner of a CI run
    draws from one pool, and from a local count of jobs otherwise. A runner that waits for a
    pool slot posts the estimate of its step in the folder beside the pipe, and a freed slot goes
    to the longest step that any runner has waiting."""

    def __init__(self, jobs):
        path = os.environ.get("JOB_POOL")
        self.shared = bool(path)
        if self.shared:
            self.pipe = os.open(path, os.O_RDWR)
            self.spare = os.open(path, os.O_RDWR | os.O_NONBLOCK)
            self.board = path + ".waiting"
            os.makedirs(self.board, exist_ok=True)
        else:
            self.count = threading.Semaphore(max(1, jobs))

    def take(self, seconds=0.0):
        if not self.shared:
            self.count.acquire()
            return b"+"
        entry = os.path.join(self.board, "%d.%d" % (os.getpid(), threading.get_ident()))
        with open(entry, "w") as handle:
            handle.write("%.1f\n" % seconds)
        try:
            while True:
                token = os.read(self.pipe, 1)
                if not self.outranked(seconds):
                    return token
                # Hand the slot back and let the longer step's runner read it
                os.write(self.pipe, token)
                time.sleep(0.3)
        finally:
            os.remove(entry)

    def outranked(self, seconds):
        """Whether another live process waits with a longer step."""
        for name in os.listdir(self.board):
            pid = int(name.split(".")[0])
            if pid == os.getpid():
                continue
            try:
                os.kill(pid, 0)
                with open(os.path.join(self.board, name)) as handle:
                    if float(handle.read() or 0) > seconds:
                        return True
            except (OSError, ValueError):
                continue
        return False

    def try_take(self):
        """Take a free slot without waiting, or return None, also while another runner waits."""
        if self.shared:
            if self.outranked(-1.0):
                return None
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


def run_measured(command, log, timeout, cwd=None, env=None):
    """Run a command with its output in an open log; return its exit code, or 'timeout' after
    the whole process group is killed, and its CPU seconds, user and system."""
    proc = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, cwd=cwd, env=env,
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


def run_queue(slots, jobs, function):
    """Run function(job) for each (seconds, job) pair, the longest first, each once it holds a
    slot. The function returns its result and the pairs that its end makes ready, which join
    the queue. Yield the results in the order they end."""
    ready, ended, ready_changed = [], queue.Queue(), threading.Condition()
    order, running = itertools.count(), [0]

    def add(pairs):
        for seconds, job in pairs:
            heapq.heappush(ready, (-seconds, next(order), job))

    def one(job, token):
        more = []
        try:
            result, more = function(job)
            ended.put((True, result))
        except BaseException as error:
            ended.put((False, error))
        finally:
            slots.give(token)
            with ready_changed:
                add(more)
                running[0] -= 1
                ready_changed.notify_all()

    def feed():
        while True:
            with ready_changed:
                while not ready and running[0]:
                    ready_changed.wait()
                if not ready:
                    ended.put(None)
                    return
                seconds = -ready[0][0]
            token = slots.take(seconds)
            with ready_changed:
                job = heapq.heappop(ready)[2]
                running[0] += 1
            threading.Thread(target=one, args=(job, token)).start()

    add(jobs)
    threading.Thread(target=feed, daemon=True).start()
    for item in iter(ended.get, None):
        if not item[0]:
            raise item[1]
        yield item[1]


def main(argv):
    """Shell runners: 'take STEP SECONDS' returns once a pool slot is held, ranked by the step's
    seconds in the table or else the given ones, and the caller writes one byte back to the pool
    when its step ends. 'run STEP SECONDS COMMAND...' holds a slot while the command runs and
    exits with its code. Without a pool, run starts the command at once."""
    if len(argv) < 4 or argv[1] not in ("take", "run") or (argv[1] == "take" and len(argv) != 4):
        sys.exit("usage: job_slots.py take STEP SECONDS | run STEP SECONDS COMMAND...")
    seconds = read_durations().get(argv[2], float(argv[3]))
    if argv[1] == "take":
        if not os.environ.get("JOB_POOL"):
            sys.exit("job_slots.py take: JOB_POOL is not set")
        Slots(1).take(seconds)
        return 0
    slots = Slots(1)
    token = slots.take(seconds)
    try:
        return subprocess.call(argv[4:])
    finally:
        slots.give(token)


if __name__ == "__main__":
    sys.exit(main(sys.argv))
