"""Stopping a tool run with every process it started."""
import os
import pathlib
import signal


def session_members(session):
    members = []
    for entry in pathlib.Path("/proc").iterdir():
        if not entry.name.isdigit():
            continue
        try:
            stat = (entry / "stat").read_text()
        except OSError:
            continue
        fields = stat.rsplit(")", 1)[1].split()
        if fields[0] != "Z" and int(fields[3]) == session:
            members.append(int(entry.name))
    return members


def stop_session(session):
    """Kill every process of the session that a run was started in with start_new_session.

    The prover starts its solvers in process groups of their own, so stopping the run's group
    would leave them running. A process forked during the sweep is caught by the next one.
    """
    if not pathlib.Path("/proc/self/stat").exists():
        os.killpg(session, signal.SIGKILL)
        return
    for _ in range(5):
        members = session_members(session)
        if not members:
            return
        for pid in members:
            try:
                os.kill(pid, signal.SIGKILL)
            except OSError:
                pass
