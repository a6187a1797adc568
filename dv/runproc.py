"""Run a command in a process group of its own, with a wall-clock limit"""

import os
import signal
import subprocess


def run_in_group(command, cwd, timeout, shell=False):
    """Return the exit code and output, or None for the code after a time-out.

    The command starts in a session of its own, so a time-out stops the whole group
    (the simulator or the solvers under a shell) and not only its first process.
    """
    proc = subprocess.Popen(command, shell=shell, cwd=cwd, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True, errors="replace",
                            start_new_session=True)
    try:
        output, _ = proc.communicate(timeout=timeout)
        return proc.returncode, output
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        output, _ = proc.communicate()
        return None, output
