# =============================================================================
# frames.py : frame parsing, checksum checks and capture dissection
# =============================================================================

import shutil
import subprocess
from pathlib import Path

from scapy.all import IP, UDP, Ether, raw, wrpcap
from scapy.contrib.roce import BTH

from .model import (
    AETH_OPCODES,
    ETH_HEADER,
    ICRC_BYTES,
    RETH_OPCODES,
    ROCE_PORT,
    Packet,
    icrc,
    ipv4_checksum,
)

# -----------------------------------------------------------------------------
# Parsing
# -----------------------------------------------------------------------------


class FrameError(Exception):
    pass


def parse_frame(frame):
    """Parse a frame with scapy, check its checksums, return a Packet. Raises FrameError."""
    frame = bytes(frame)
    faults = []
    if len(frame) < ETH_HEADER + 20 + 8 + 12 + ICRC_BYTES:
        raise FrameError(f"frame of {len(frame)} bytes is too short")

    parsed = Ether(frame)
    if IP not in parsed or UDP not in parsed or BTH not in parsed:
        raise FrameError(f"not Ether/IPv4/UDP/BTH: {parsed.summary()}")
    ip = parsed[IP]
    udp = parsed[UDP]
    bth = parsed[BTH]

    # IPv4 and UDP fields
    if ip.ihl != 5 or ip.version != 4:
        faults.append(f"IPv4 version/IHL 0x{ip.version:x}{ip.ihl:x}")
    if ip.len != len(frame) - ETH_HEADER:
        faults.append(f"IPv4 total length {ip.len}, frame gives {len(frame) - ETH_HEADER}")
    if ip.id != 0 or int(ip.flags) != 2 or ip.frag != 0:
        faults.append(f"IPv4 id {ip.id} flags {ip.flags} offset {ip.frag}")
    if ip.proto != 17:
        faults.append(f"IPv4 protocol {ip.proto}")
    if udp.dport != ROCE_PORT:
        faults.append(f"UDP destination port {udp.dport}")
    if udp.len != len(frame) - ETH_HEADER - 20:
        faults.append(f"UDP length {udp.len}, frame gives {len(frame) - ETH_HEADER - 20}")
    if udp.chksum != 0:
        faults.append(f"UDP checksum 0x{udp.chksum:04x}")

    # checksums, by scapy's rebuild and by the model's own functions
    header = frame[ETH_HEADER:ETH_HEADER + 20]
    if ipv4_checksum(header) != 0:
        faults.append("IPv4 checksum does not verify")
    rebuilt = parsed.copy()
    rebuilt[IP].chksum = None
    rebuilt[BTH].icrc = None
    rebuilt_bytes = raw(rebuilt)
    if rebuilt_bytes[ETH_HEADER + 10:ETH_HEADER + 12] != frame[ETH_HEADER + 10:ETH_HEADER + 12]:
        faults.append("IPv4 checksum differs from scapy's")
    if rebuilt_bytes[-ICRC_BYTES:] != frame[-ICRC_BYTES:]:
        faults.append(
            f"ICRC {frame[-4:].hex()} differs from scapy's {rebuilt_bytes[-4:].hex()}"
        )
    if icrc(frame[:-ICRC_BYTES]).to_bytes(4, "little") != frame[-ICRC_BYTES:]:
        faults.append("ICRC differs from the model's")

    # transport headers
    if bth.migreq != 1 or bth.version != 0 or bth.fecn or bth.becn or bth.resv6 or bth.resv7:
        faults.append(
            f"BTH flags migreq {bth.migreq} tver {bth.version} byte 4 "
            f"{bth.fecn}{bth.becn}/{bth.resv6} reserved {bth.resv7}"
        )
    body = frame[ETH_HEADER + 20 + 8 + 12:-ICRC_BYTES]
    reth = aeth = None
    if bth.opcode in RETH_OPCODES:
        if len(body) < 16:
            raise FrameError("RETH missing")
        reth = (
            int.from_bytes(body[0:8], "big"),
            int.from_bytes(body[8:12], "big"),
            int.from_bytes(body[12:16], "big"),
        )
        body = body[16:]
    elif bth.opcode in AETH_OPCODES:
        if len(body) < 4:
            raise FrameError("AETH missing")
        aeth = (body[0], int.from_bytes(body[1:4], "big"))
        body = body[4:]
    pad = bth.padcount
    if pad > len(body):
        raise FrameError(f"pad count {pad} longer than the payload area")
    payload = body[:len(body) - pad]
    if any(body[len(body) - pad:]):
        faults.append("pad bytes not zero")

    if faults:
        raise FrameError("; ".join(faults))

    return Packet(
        opcode=bth.opcode,
        psn=bth.psn,
        dest_qpn=bth.dqpn,
        payload=bytes(payload),
        se=bool(bth.solicited),
        ackreq=bool(bth.ackreq),
        reth=reth,
        aeth=aeth,
    ), pad


def header_fields(frame):
    """Per-frame values that do not depend on the transport: addresses, ports, TOS, TTL, pkey."""
    frame = bytes(frame)
    return {
        "dst_mac": int.from_bytes(frame[0:6], "big"),
        "src_mac": int.from_bytes(frame[6:12], "big"),
        "ethertype": int.from_bytes(frame[12:14], "big"),
        "tos": frame[15],
        "ttl": frame[22],
        "src_ip": int.from_bytes(frame[26:30], "big"),
        "dst_ip": int.from_bytes(frame[30:34], "big"),
        "udp_sport": int.from_bytes(frame[34:36], "big"),
        "pkey": int.from_bytes(frame[44:46], "big"),
    }


# -----------------------------------------------------------------------------
# Capture file and dissection
# -----------------------------------------------------------------------------


def write_pcap(path, frames):
    path = Path(path)
    path.parent.mkdir(parents=True, exist_ok=True)
    wrpcap(str(path), [Ether(bytes(frame)) for frame in frames])
    return path


def payload_heuristics(tshark):
    """Heuristic dissectors that would read random payload bytes as upper-layer protocols."""
    result = subprocess.run([tshark, "-G", "heuristic-decodes"], capture_output=True, text=True, timeout=60)
    names = []
    for line in result.stdout.splitlines():
        fields = line.split("\t")
        if len(fields) >= 5 and fields[0] == "infiniband.payload":
            names.append(fields[4])
    return names


def dissect(path, expected_frames):
    """Run tshark over the capture. Returns a list of faults; a missing tshark is a fault."""
    tshark = shutil.which("tshark")
    if tshark is None:
        return ["tshark is not installed, so the capture was not dissected"]

    # Payloads are random bytes, so the dissectors that guess what a payload carries are off
    command = [tshark, "-r", str(path), "-V", "-d", f"udp.port=={ROCE_PORT},infiniband"]
    for name in payload_heuristics(tshark):
        command += ["--disable-heuristic", name]
    result = subprocess.run(command, capture_output=True, text=True, timeout=600)
    if result.returncode != 0:
        return [f"tshark exit code {result.returncode}: {result.stderr.strip()[:300]}"]

    faults = []
    text = result.stdout
    frames = sum(1 for line in text.splitlines() if line.startswith("Frame "))
    if frames != expected_frames:
        faults.append(f"tshark dissected {frames} frames, the capture holds {expected_frames}")
    for marker in ("Malformed Packet", "[Malformed", "Expert Info (Error"):
        if marker in text:
            line = next(line for line in text.splitlines() if marker in line)
            faults.append(f"tshark reports a malformed frame: {line.strip()}")
            break
    decoded = sum(1 for line in text.splitlines() if line.startswith("InfiniBand"))
    if decoded != expected_frames:
        faults.append(f"tshark decoded {decoded} of {expected_frames} frames as InfiniBand")
    return faults
