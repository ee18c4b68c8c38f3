#!/usr/bin/env python3
"""Model scripts run in children forked from one Python that has already imported the
model and compiled galois' field arithmetic."""

import json
import os
import runpy
import select
import signal
import subprocess
import sys
import threading
import time
import traceback
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]

# galois compiles its GF(16) functions with numba in every new process, which takes
# 4 to 7 s of CPU against well under a second for the model work of most cases
WARM_PROFILES = ("default", "worn")
WARM_MODULES = ("gen_vectors", "gen_jobs", "gen_flow", "check_flow")


# Server

def warm_up(model):
    sys.path.insert(0, str(model))
    import numpy as np
    from vy_model import profiles
    from vy_model.encoder import Encoder

    for name in WARM_PROFILES:
        encoder = Encoder(profiles.load(name))
        encoder.encode(encoder.random_payload(np.random.default_rng(0), 1))
    for name in WARM_MODULES:
        __import__(name)


def run_child(model, request, replies, wake):
    """Runs one script in a forked child as `python3 script args` would, and never returns."""
    code = 1
    try:
        signal.set_wakeup_fd(-1)
        signal.signal(signal.SIGCHLD, signal.SIG_DFL)
        for fd in (replies, *wake):
            os.close(fd)
        log = os.open(request["log"], os.O_WRONLY | os.O_CREAT | os.O_TRUNC, 0o644)
        os.dup2(log, 1)
        os.dup2(log, 2)
        os.close(log)
        null = os.open(os.devnull, os.O_RDONLY)
        os.dup2(null, 0)
        os.close(null)
        os.chdir(request["cwd"])
        if request.get("nice"):
            os.nice(request["nice"])
        script = request["script"]
        sys.argv = [script, *request["args"]]
        sys.path[0] = str(Path(script).resolve().parent)
        try:
            # The child holds the model of the folder it was warmed on
            if Path(script).resolve().parent != model:
                raise RuntimeError(f"{script} is not a script of the model in {model}")
            runpy.run_path(script, run_name="__main__")
            code = 0
        except SystemExit as stop:
            if stop.code is None or isinstance(stop.code, int):
                code = stop.code or 0
            else:
                print(stop.code, file=sys.stderr)
        except BaseException:
            traceback.print_exc()
    finally:
        try:
            sys.stdout.flush()
            sys.stderr.flush()
        finally:
            os._exit(code)


def serve(model):
    # Replies go out on their own descriptor, so that nothing a script prints can reach them
    replies = os.dup(1)
    os.dup2(2, 1)
    warm_up(model)

    def reply(message):
        os.write(replies, (json.dumps(message) + "\n").encode())

    wake = os.pipe()
    os.set_blocking(wake[1], False)
    signal.set_wakeup_fd(wake[1])
    signal.signal(signal.SIGCHLD, lambda *_: None)

    running = {}
    pending = b""
    reading = True
    while reading or running:
        ready, _, _ = select.select([0, wake[0]] if reading else [wake[0]], [], [])
        if wake[0] in ready:
            os.read(wake[0], 4096)
        if 0 in ready:
            data = os.read(0, 1 << 16)
            reading = bool(data)
            pending += data
            while b"\n" in pending:
                line, pending = pending.split(b"\n", 1)
                request = json.loads(line)
                sys.stdout.flush()
                sys.stderr.flush()
                pid = os.fork()
                if pid == 0:
                    run_child(model, request, replies, wake)
                running[pid] = request["id"]
                reply({"id": request["id"], "pid": pid})
        while running:
            pid, status, usage = os.wait4(-1, os.WNOHANG)
            if pid == 0:
                break
            reply({"id": running.pop(pid), "code": os.waitstatus_to_exitcode(status),
                   "cpu": round(usage.ru_utime + usage.ru_stime, 2)})
    return 0


# Client

class ModelPool:
    """Starts the server and runs scripts through it from any thread. A run returns
    (exit code, or None on time-out, output, wall seconds, CPU seconds)."""

    def __init__(self, log, model=ROOT / "dv" / "model"):
        self.log = Path(log)
        self.log.parent.mkdir(parents=True, exist_ok=True)
        self.cwd = Path(model).resolve().parents[1]
        with open(self.log, "w") as errors:
            self.server = subprocess.Popen([sys.executable, __file__, str(Path(model).resolve())], cwd=ROOT,
                                           stdin=subprocess.PIPE, stdout=subprocess.PIPE, stderr=errors)
        self.lock = threading.Lock()
        self.runs = {}
        self.count = 0
        self.ended = False
        self.reader = threading.Thread(target=self.read, daemon=True)
        self.reader.start()

    def read(self):
        for line in self.server.stdout:
            message = json.loads(line)
            with self.lock:
                entry = self.runs.get(message["id"])
            if entry is None:
                continue
            if "pid" in message:
                entry["pid"] = message["pid"]
            else:
                entry.update(code=message["code"], cpu=message["cpu"])
                entry["done"].set()
        # A server that ends leaves its runs failed, never passed
        with self.lock:
            self.ended = True
            for entry in self.runs.values():
                entry["done"].set()

    def server_error(self):
        lines = [line for line in self.log.read_text(errors="replace").splitlines() if line.strip()]
        return f"model server ended: {' | '.join(lines[-3:]) or 'no output'}"

    def run(self, script, args, log, timeout, nice=0):
        start = time.monotonic()
        log = Path(log)
        log.parent.mkdir(parents=True, exist_ok=True)
        log.unlink(missing_ok=True)
        entry = {"done": threading.Event(), "pid": None, "code": None, "cpu": 0.0}
        request = {"script": str(script), "args": [str(arg) for arg in args], "log": str(log),
                   "cwd": str(self.cwd), "nice": nice}
        with self.lock:
            if self.ended:
                return 1, self.server_error(), 0.0, 0.0
            self.count += 1
            request["id"] = self.count
            self.runs[self.count] = entry
            try:
                self.server.stdin.write((json.dumps(request) + "\n").encode())
                self.server.stdin.flush()
            except OSError:
                self.ended = True
        timed_out = not entry["done"].wait(timeout)
        if timed_out and entry["pid"]:
            try:
                os.kill(entry["pid"], signal.SIGKILL)
            except ProcessLookupError:
                pass
            entry["done"].wait(60)
        with self.lock:
            self.runs.pop(request["id"], None)
        output = log.read_text(errors="replace") if log.is_file() else ""
        if entry["code"] is None and not timed_out:
            return 1, output + "\n" + self.server_error(), time.monotonic() - start, 0.0
        return (None if timed_out else entry["code"]), output, time.monotonic() - start, entry["cpu"]

    def close(self):
        """Waits for the server, so that its children's CPU time counts to this process."""
        try:
            self.server.stdin.close()
        except OSError:
            pass
        self.server.wait()
        self.reader.join()


if __name__ == "__main__":
    sys.exit(serve(Path(sys.argv[1])))
