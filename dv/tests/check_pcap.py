#!/usr/bin/env python3
"""Rewritten-frame check with tshark's PTP dissector."""

import os
import shutil
import subprocess
import sys

FIELDS = ["frame.number", "ptp.v2.messagetype", "udp.checksum.status", "_ws.malformed",
          "_ws.expert.severity", "_ws.expert.message", "eth.type", "udp.port"]
SEVERITY_ERROR = 0x00800000
CHECKSUM_BAD = 2


# A missing tshark or an empty capture fails, so the check never passes unrun
def check(path):
    if not os.path.isfile(path) or os.path.getsize(path) <= 24:
        print("check_pcap: %s: missing or empty capture" % path)
        return 1
    cmd = ["tshark", "-n", "-r", path, "-o", "udp.check_checksum:TRUE",
           "-d", "udp.port==319,ptp", "-d", "udp.port==320,ptp", "-T", "fields",
           "-E", "separator=|", "-E", "occurrence=a", "-E", "aggregator=;"]
    for field in FIELDS:
        cmd += ["-e", field]
    result = subprocess.run(cmd, capture_output=True, text=True)
    if result.returncode != 0:
        print("check_pcap: %s: tshark failed: %s" % (path, result.stderr.strip()))
        return 1
    frames = 0
    bad = 0
    for line in result.stdout.splitlines():
        number, msg_type, csum, malformed, severity, message, _, _ = (line.split("|") + [""] * 8)[:8]
        frames += 1
        problems = []
        if not msg_type:
            problems.append("not dissected as PTP")
        if malformed:
            problems.append("malformed")
        if any(s and int(s, 0) >= SEVERITY_ERROR for s in severity.split(";")):
            problems.append("expert error: %s" % message)
        if csum and any(c and int(c) == CHECKSUM_BAD for c in csum.split(";")):
            problems.append("bad UDP checksum")
        if problems:
            bad += 1
            if bad <= 20:
                print("check_pcap: %s: frame %s: %s" % (path, number, ", ".join(problems)))
    print("check_pcap: %s: %d frames, %d bad" % (path, frames, bad))
    if frames == 0:
        return 1
    return 1 if bad else 0


def main():
    if len(sys.argv) < 2:
        print("usage: check_pcap.py CAPTURE...")
        return 1
    if shutil.which("tshark") is None:
        print("check_pcap: tshark is not installed (apt-get install tshark)")
        return 1
    failed = sum(check(path) for path in sys.argv[1:])
    print("check_pcap: %d captures good, %d bad" % (len(sys.argv) - 1 - failed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
