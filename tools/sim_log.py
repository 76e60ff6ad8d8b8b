"""Runtime errors and failed assertions as the simulators report them in a log."""

import re

# Poppy gives the time and scope on the line after its report, Verilator the time in front
POPPY_REPORT = re.compile(r"^(?:ERROR|FATAL): (\S+:\d+): (.*)\n\s+Time: (\d+)\s+Scope: (\S+)", re.MULTILINE)
VERILATOR_REPORT = re.compile(r"^\[(\d+)\] %(?:Error|Fatal): (\S+:\d+): (.*)", re.MULTILINE)

# Poppy tags its own run-time checks in brackets. Only a failed assertion is the test's.
POPPY_ASSERTION = "[ProcAssertFail]"
VERILATOR_ASSERTION = "Assertion failed"


def first_report(text):
    """Position and brief text of the first $error, $fatal or failed assertion, or None."""
    found = []
    for match in POPPY_REPORT.finditer(text):
        where, message, time_stamp, scope = match.groups()
        if message.startswith(POPPY_ASSERTION):
            message = f"assertion {scope.rsplit('.', 1)[-1]} failed"
        elif message.startswith("["):
            continue
        found.append((match.start(), f"{message.strip()} ({where}, time {time_stamp})"))
        break
    match = VERILATOR_REPORT.search(text)
    if match:
        time_stamp, where, message = match.groups()
        if message.startswith(VERILATOR_ASSERTION):
            message = "assertion failed" + message[len(VERILATOR_ASSERTION):]
        found.append((match.start(), f"{message.strip()} ({where}, time {time_stamp})"))
    return min(found) if found else None
