"""Runs a command with its output kept in a log of bounded size."""

import os
import signal
import subprocess
import threading

# A failing simulation can report an error in every cycle until its watchdog,
# which once wrote more than 2 GB for one mutant, so a log keeps the first
# HEAD_BYTES and the last TAIL_BYTES of the output. The verdict lines come at
# the end and stay in the log.
HEAD_BYTES = 4 << 20
TAIL_BYTES = 1 << 20
CHUNK_BYTES = 1 << 16


def _collect(stream, out, head, tail, state):
    written = 0
    kept = bytearray()
    while True:
        chunk = stream.read1(CHUNK_BYTES)
        if not chunk:
            break
        if written < head:
            part = chunk[:head - written]
            out.write(part)
            written += len(part)
            chunk = chunk[len(part):]
        if chunk:
            kept += chunk
            state["dropped"] += len(chunk)
            if len(kept) > tail:
                del kept[:len(kept) - tail]
    # the kept tail starts at a whole line
    if state["dropped"] > len(kept) and b"\n" in kept:
        del kept[:kept.index(b"\n") + 1]
    state["dropped"] -= len(kept)
    state["tail"] = bytes(kept)


def run_logged(cmd, log, timeout=None, cwd=None, env=None, head=HEAD_BYTES, tail=TAIL_BYTES):
    """Appends the output of cmd to the file log.

    Returns the exit code, or None when the wall-clock limit stopped the
    command. The command runs in a process group of its own, which is killed
    as a whole at the limit, so no child is left holding the output.
    """
    state = {"dropped": 0, "tail": b""}
    with open(log, "ab") as out:
        proc = subprocess.Popen(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, cwd=cwd,
                                env=env, start_new_session=True)
        reader = threading.Thread(target=_collect, args=(proc.stdout, out, head, tail, state),
                                  daemon=True)
        reader.start()
        code = None
        try:
            code = proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            _kill_group(proc)
        except BaseException:
            _kill_group(proc)
            raise
        reader.join()
        proc.stdout.close()
        if state["dropped"]:
            out.write(f"\nRUNNER: {state['dropped']} bytes of output left out here\n".encode())
            out.write(state["tail"])
    return code


def _kill_group(proc):
    try:
        os.killpg(proc.pid, signal.SIGKILL)
    except ProcessLookupError:
        pass
    proc.wait()
