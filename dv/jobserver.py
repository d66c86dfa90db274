#!/usr/bin/env python3
# ============================================================================
# jobserver.py  Job slots shared with the calling make
# ============================================================================

import argparse
import heapq
import itertools
import os
import re
import select
import subprocess
import sys
import threading


def jobserver_fds():
    """Read and write ends of the jobserver of the calling make, or None.

    The read end is opened anew and without blocking, so that a wait for a
    token can also watch for the release of this process's own slot.
    """
    flags = os.environ.get("MAKEFLAGS", "")
    match = re.search(r"--jobserver-auth=fifo:(\S+)", flags)
    try:
        if match:
            fd = os.open(match.group(1), os.O_RDWR | os.O_NONBLOCK)
            return fd, fd
        match = re.search(r"--jobserver-(?:auth|fds)=(\d+),(\d+)", flags)
        if match:
            writer = int(match.group(2))
            os.fstat(writer)
            reader = os.open(f"/proc/self/fd/{match.group(1)}", os.O_RDONLY | os.O_NONBLOCK)
            return reader, writer
    except OSError:
        pass
    return None


class Slots:
    """At most limit jobs at once, and within the jobserver of make when there is one.

    make has already counted this process as one job, so one slot needs no
    token. Every further slot holds a token read from the jobserver until it
    is released.
    """

    def __init__(self, limit):
        self.limit = threading.BoundedSemaphore(max(1, limit))
        self.lock = threading.Lock()
        self.own_free = True
        self.fds = jobserver_fds()
        self.wake = os.pipe()
        os.set_blocking(self.wake[0], False)

    def acquire(self):
        self.limit.acquire()
        while True:
            with self.lock:
                if self.own_free or self.fds is None:
                    self.own_free = False
                    return None
            try:
                token = os.read(self.fds[0], 1)
                if token:
                    return token
            except (BlockingIOError, InterruptedError):
                pass

            # Another process may take the token first, so wait and try again
            select.select([self.fds[0], self.wake[0]], [], [])
            try:
                os.read(self.wake[0], 64)
            except BlockingIOError:
                pass

    def release(self, token):
        if token is None:
            with self.lock:
                self.own_free = True
            os.write(self.wake[1], b"x")
        else:
            os.write(self.fds[1], token)
        self.limit.release()


class Queue:
    """Ready jobs, costliest first, each started once a slot is free.

    A job is a callable and may add further jobs while it runs, as a build
    adds the runs of its tests.
    """

    def __init__(self, slots):
        self.slots = slots
        self.ready = []
        self.order = itertools.count()
        self.running = 0
        self.errors = []
        self.condition = threading.Condition()

    def add(self, cost, job):
        with self.condition:
            heapq.heappush(self.ready, (-cost, next(self.order), job))
            self.condition.notify_all()

    def _work(self, job, token):
        try:
            job()
        except BaseException as error:
            self.errors.append(error)
        finally:
            self.slots.release(token)
            with self.condition:
                self.running -= 1
                self.condition.notify_all()

    def run(self):
        threads = []
        while True:
            with self.condition:
                while not self.ready and self.running:
                    self.condition.wait()
                if not self.ready:
                    break

            # Take the slot first, so that the job chosen is the costliest ready then
            token = self.slots.acquire()
            with self.condition:
                _, _, job = heapq.heappop(self.ready)
                self.running += 1
            thread = threading.Thread(target=self._work, args=(job, token))
            thread.start()
            threads.append(thread)
        for thread in threads:
            thread.join()
        if self.errors:
            raise self.errors[0]


# ============================================================================
# Command line
# ============================================================================


def main():
    parser = argparse.ArgumentParser(
        description="Run shell commands, one a line of standard input, in slots of the "
        "calling make's jobserver, in the order given. Exits 1 when any command failed.")
    parser.add_argument("-j", dest="jobs", type=int, default=os.cpu_count())
    args = parser.parse_args()

    commands = [line for line in sys.stdin.read().splitlines() if line.strip()]
    queue = Queue(Slots(args.jobs))
    failed = []

    def job(command):
        def run():
            if subprocess.run(command, shell=True).returncode != 0:
                failed.append(command)
        return run

    for position, command in enumerate(commands):
        queue.add(len(commands) - position, job(command))
    queue.run()
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
