#!/usr/bin/env python3
"""Decode the one-step Syncs captured by tb_txts with tshark and compare them
with the expectations the testbench wrote next to the capture."""

import argparse
import os
import shutil
import struct
import subprocess
import sys
import zlib

FIELDS = [
    "frame.number",
    "ptp.v2.messagetype",
    "ptp.v2.flags.twostep",
    "ptp.v2.sdr.origintimestamp.seconds",
    "ptp.v2.sdr.origintimestamp.nanoseconds",
    "ptp.v2.correction.ns",
    "ptp.v2.correction.subns",
    "ptp.v2.sequenceid",
    "udp.checksum",
    "eth.fcs.status",
]

# Wireshark reports the FCS status as a checksum status code
FCS_STATUS = {"0": "bad", "1": "good"}


def read_pcap(path):
    """Return the frames of a little-endian libpcap file with an Ethernet link type."""
    with open(path, "rb") as f:
        data = f.read()
    magic, _, _, _, _, _, link = struct.unpack_from("<IHHiIII", data, 0)
    if magic != 0xA1B2C3D4 or link != 1:
        raise ValueError(f"{path}: not a little-endian Ethernet pcap")
    frames = []
    at = 24
    while at < len(data):
        _, _, incl, _ = struct.unpack_from("<IIII", data, at)
        at += 16
        frames.append(data[at : at + incl])
        at += incl
    return frames


def read_expectations(path):
    rows = []
    with open(path) as f:
        for line in f:
            if line.startswith("#") or not line.strip():
                continue
            words = line.split()
            rows.append(
                {
                    "frame": int(words[0]),
                    "messagetype": int(words[1]),
                    "twostep": int(words[2]),
                    "seconds": int(words[3]),
                    "nanoseconds": int(words[4]),
                    "correction": int(words[5]),
                    "sequenceid": int(words[6]),
                    "udp_checksum": words[7],
                    "fcs": words[8],
                    "name": " ".join(words[9:]),
                }
            )
    return rows


def decode(tshark, pcap):
    cmd = [tshark, "-r", pcap, "-o", "eth.fcs:TRUE", "-o", "eth.check_fcs:TRUE", "-T", "fields"]
    cmd += ["-E", "separator=/t", "-E", "occurrence=f"]
    for field in FIELDS:
        cmd += ["-e", field]
    result = subprocess.run(cmd, capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError(f"tshark failed: {result.stderr.strip()}")
    return [dict(zip(FIELDS, line.split("\t"))) for line in result.stdout.splitlines()]


def compare(want, got, frame):
    """Return a list of mismatches for one frame."""
    errors = []
    corr = want["correction"]
    checks = [
        ("messageType", got["ptp.v2.messagetype"], want["messagetype"], lambda v: int(v, 0)),
        ("twoStepFlag", got["ptp.v2.flags.twostep"], want["twostep"], lambda v: int(v in ("True", "1"))),
        ("originTimestamp seconds", got["ptp.v2.sdr.origintimestamp.seconds"], want["seconds"], int),
        ("originTimestamp nanoseconds", got["ptp.v2.sdr.origintimestamp.nanoseconds"], want["nanoseconds"], int),
        ("correctionField ns", got["ptp.v2.correction.ns"], corr >> 16, int),
        ("sequenceId", got["ptp.v2.sequenceid"], want["sequenceid"], int),
    ]
    for name, text, expected, convert in checks:
        try:
            value = convert(text)
        except ValueError:
            errors.append(f"{name} not decoded ({text!r})")
            continue
        if value != expected:
            errors.append(f"{name} {value}, expected {expected}")

    # Wireshark prints the sub-nanosecond part rounded to about 15 digits
    subns = (corr & 0xFFFF) / 65536
    try:
        if abs(float(got["ptp.v2.correction.subns"]) - subns) > 1e-9:
            errors.append(f"correctionField subns {got['ptp.v2.correction.subns']}, expected {subns}")
    except ValueError:
        errors.append("correctionField subns not decoded")

    udp = got["udp.checksum"]
    if want["udp_checksum"] == "-":
        if udp:
            errors.append(f"UDP checksum {udp} on a frame without UDP")
    elif not udp or int(udp, 0) != int(want["udp_checksum"], 0):
        errors.append(f"UDP checksum {udp or 'missing'}, expected {want['udp_checksum']}")

    # Check the FCS from the raw octets, and against tshark where it checks one
    fcs = "good" if zlib.crc32(frame[:-4]) == int.from_bytes(frame[-4:], "little") else "bad"
    if fcs != want["fcs"]:
        errors.append(f"FCS {fcs}, expected {want['fcs']}")
    status = got["eth.fcs.status"]
    if status and FCS_STATUS.get(status) != want["fcs"]:
        errors.append(f"tshark FCS status {status}, expected {want['fcs']}")
    return errors, bool(status)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("pcap")
    parser.add_argument("expectations")
    parser.add_argument("--out", default="build/pcap", help="folder for the decoded fields")
    args = parser.parse_args()

    tshark = shutil.which("tshark")
    if tshark is None:
        print("pcap-check: tshark not found, install it (apt-get install tshark)")
        return 1
    version = subprocess.run([tshark, "-v"], capture_output=True, text=True).stdout.splitlines()
    print(f"pcap-check: {version[0] if version else tshark}")

    frames = read_pcap(args.pcap)
    wants = read_expectations(args.expectations)
    print(f"pcap-check: {len(frames)} frames in {args.pcap}, {len(wants)} expectations")
    print("pcap-check: decoding with tshark")
    gots = decode(tshark, args.pcap)

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "decoded.tsv"), "w") as f:
        f.write("\t".join(FIELDS) + "\n")
        for got in gots:
            f.write("\t".join(got.get(field, "") for field in FIELDS) + "\n")

    count_ok = frames and len(frames) == len(wants) == len(gots)
    if not count_ok:
        print(f"pcap-check: FAIL {len(frames)} frames, {len(wants)} expectations, {len(gots)} decoded")

    failed = 0

    checked = 0
    tshark_fcs = 0
    bad_fcs = 0
    for want, got, frame in zip(wants, gots, frames):
        errors, by_tshark = compare(want, got, frame)
        checked += 1
        tshark_fcs += by_tshark
        bad_fcs += want["fcs"] == "bad"
        if errors:
            failed += 1
            if failed <= 20:
                print(f"pcap-check: FAIL frame {want['frame']} ({want['name']}): {'; '.join(errors)}")
        if checked % 500 == 0:
            print(f"pcap-check: {checked} frames compared")

    print(f"pcap-check: FCS checked by tshark in {tshark_fcs} frames and by CRC-32 in all {checked}")
    print(f"pcap-check: {bad_fcs} frames expected with a bad FCS")
    print(f"pcap-check: {checked - failed} passed, {failed} failed")
    return 0 if count_ok and not failed else 1


if __name__ == "__main__":
    sys.exit(main())
