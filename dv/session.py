"""Child jobs in sessions of their own, stopped with the runner"""

import os
import signal
import subprocess

# Sessions of the jobs that are running
RUNNING = set()


def stop(signum, frame):
    for pid in list(RUNNING):
        try:
            os.killpg(pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    os._exit(128 + signum)


def stop_on_signals():
    signal.signal(signal.SIGINT, stop)
    signal.signal(signal.SIGTERM, stop)


def run(args, log, timeout, cwd=None, env=None):
    """Run args with its output in the open file log. Return the exit code, or
    None when the time limit ended the job and everything it started."""
    process = subprocess.Popen(args, cwd=cwd, env=env, stdout=log, stderr=subprocess.STDOUT,
                               start_new_session=True)
    RUNNING.add(process.pid)
    try:
        return process.wait(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        return None
    finally:
        RUNNING.discard(process.pid)
