"""Run a command in a process group of its own, with a wall-clock limit"""

import os
import re
import signal
import subprocess
import threading
import time


def run_in_group(command, cwd, timeout, shell=False):
    """Return the exit code and output, or None for the code after a time-out.

    The command starts in a session of its own, so a time-out stops the whole group
    (the simulator or the solvers under a shell) and not only its first process.
    """
    code, output, _ = run_measured(command, cwd, timeout, shell)
    return code, output


def group_cpu(pgid):
    """CPU seconds of the live processes of a group and of the children they reaped."""
    tick = os.sysconf("SC_CLK_TCK")
    total = 0
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat") as handle:
                fields = handle.read().rsplit(")", 1)[1].split()
        except (OSError, IndexError):
            continue
        if int(fields[2]) == pgid:
            total += sum(int(value) for value in fields[11:15])
    return total / tick


def stop_group(pid):
    """Kill a process group, which may already be gone."""
    try:
        os.killpg(pid, signal.SIGKILL)
    except ProcessLookupError:
        pass


def run_measured(command, cwd, timeout, shell=False):
    """Return the exit code (None after a time-out), the output and the CPU seconds.

    The CPU time is user plus system time of the command and every process it waited
    for, taken from the kernel when the command is reaped. After a time-out it is the
    group's time up to the kill.
    """
    proc = subprocess.Popen(command, shell=shell, cwd=cwd, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True, errors="replace",
                            start_new_session=True)

    # Read the output beside the wait, so a full pipe never stalls the command
    chunks = []
    reader = threading.Thread(target=lambda: chunks.append(proc.stdout.read()), daemon=True)
    reader.start()

    # Poll for the exit, because only wait4 gives the usage of the finished group
    deadline = time.monotonic() + timeout
    timed_out = False
    cut_short = 0.0
    while True:
        pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
        if pid == proc.pid:
            break
        if time.monotonic() > deadline:
            timed_out = True
            cut_short = group_cpu(proc.pid)
            stop_group(proc.pid)
            pid, status, usage = os.wait4(proc.pid, 0)
            break
        time.sleep(0.1)

    # Wait for the rest of the group to close the output, as long as the limit allows
    reader.join(max(0.0, deadline - time.monotonic()))
    if reader.is_alive():
        timed_out = True
        cut_short = max(cut_short, group_cpu(proc.pid))
        stop_group(proc.pid)
        reader.join()
    proc.returncode = os.waitstatus_to_exitcode(status)
    proc.stdout.close()
    output = "".join(chunks)
    # A killed shell never reaps its children, so their usage is read before the kill
    cpu = max(usage.ru_utime + usage.ru_stime, cut_short)
    return (None if timed_out else proc.returncode), output, cpu


class Slots:
    """Cores shared by the commands that a runner starts.

    Under make -j the slots come from make's job server, so every runner of one make call
    shares its job count. This process holds one slot already, and reads a token from the
    server for each further one. Without a job server the runner counts its own jobs.
    """

    def __init__(self, jobs):
        self.cond = threading.Condition()
        self.free = max(1, jobs)
        self.own_free = True
        self.read_fd = self.write_fd = None
        flags = os.environ.get("MAKEFLAGS", "")
        fifo = re.search(r"--jobserver-auth=fifo:(\S+)", flags)
        pipe = re.search(r"--jobserver-auth=(\d+),(\d+)", flags)

        # Open the server afresh, so that reads of our own can wait without blocking make's
        try:
            if fifo:
                self.read_fd = os.open(fifo.group(1), os.O_RDONLY | os.O_NONBLOCK)
                self.write_fd = os.open(fifo.group(1), os.O_WRONLY)
            elif pipe:
                self.read_fd = os.open(f"/proc/self/fd/{pipe.group(1)}",
                                       os.O_RDONLY | os.O_NONBLOCK)
                self.write_fd = os.open(f"/proc/self/fd/{pipe.group(2)}", os.O_WRONLY)
        except OSError:
            self.read_fd = self.write_fd = None

    @property
    def shared(self):
        return self.read_fd is not None

    def acquire(self, count=1):
        """Wait for count slots; return what release needs to give them back."""
        if not self.shared:
            with self.cond:
                self.cond.wait_for(lambda: self.free >= count)
                self.free -= count
            return count

        # Take this process's own slot when it comes free, else a token of the server
        tokens = []
        while len(tokens) < count:
            with self.cond:
                if self.own_free:
                    self.own_free = False
                    tokens.append(None)
                    continue
            try:
                token = os.read(self.read_fd, 1)
            except BlockingIOError:
                with self.cond:
                    self.cond.wait(0.05)
                continue
            if not token:
                raise SystemExit("the job server of make closed")
            tokens.append(token)
        return tokens

    def release(self, held):
        if not self.shared:
            with self.cond:
                self.free += held
                self.cond.notify_all()
            return
        for token in held:
            if token is None:
                with self.cond:
                    self.own_free = True
                    self.cond.notify_all()
            else:
                os.write(self.write_fd, token)


# Labels of the cover points of a file, in file order, outside macro bodies
def cover_labels(path):
    code = []
    in_define = False
    for text in path.read_text(errors="replace").splitlines():
        text = text.split("//", 1)[0].rstrip()

        # Skip macro bodies, whose labels are parameters
        if in_define or text.lstrip().startswith("`define"):
            in_define = text.endswith("\\")
            continue
        code.append(text)

    # Take every label, which may stand on the line above its cover
    names = []
    text = "\n".join(code)
    for name in re.findall(r"^\s*(\w+)\s*:\s*cover\s+property\b", text, re.M):
        if name not in names:
            names.append(name)

    # Refuse a cover without a label, which no report could name
    statements = len(re.findall(r"\bcover\s+property\b", text))
    if statements != len(names):
        raise SystemExit(f"{path.name} has {statements} cover statements but {len(names)}"
                         " distinct labels")
    return names
