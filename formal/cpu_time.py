#!/usr/bin/env python3
"""Run a command and write the CPU seconds of it and of every process below it."""
import ctypes
import os
import resource
import signal
import subprocess
import sys

# The solvers of yosys-smtbmc are not always waited for, so their time would be lost. As a
# subreaper this process adopts and reaps them, and their time is counted.
PR_SET_CHILD_SUBREAPER = 36
ctypes.CDLL(None, use_errno=True).prctl(PR_SET_CHILD_SUBREAPER, 1, 0, 0, 0)

out = sys.argv[1]
proc = subprocess.Popen(sys.argv[2:])
signal.signal(signal.SIGTERM, lambda signum, frame: proc.send_signal(signal.SIGTERM))

code = 1
while True:
    try:
        pid, status = os.wait()
    except ChildProcessError:
        break
    except InterruptedError:
        continue
    if pid == proc.pid:
        code = os.waitstatus_to_exitcode(status)

usage = resource.getrusage(resource.RUSAGE_CHILDREN)
with open(out, "w") as handle:
    handle.write(f"{usage.ru_utime:.1f} {usage.ru_stime:.1f}\n")
sys.exit(code)
