#!/usr/bin/python3

import argparse
import struct
import sys

from scapy.layers.inet import IP, UDP
from scapy.layers.l2 import Ether
from scapy.utils import PcapReader

HEADER_BYTES = 64
PAYLOAD_MAX = 4096
UDP_PORT_DEFAULT = 0xD5A0
GROUP_OPCODES = {1: "DATA", 2: "REPAIR", 5: "CONFIRM", 6: "SYNC"}
PARENT_OPCODES = {3: "NACK", 4: "ACK"}
BLOCK_OPCODES = (3, 5)


def ip_checksum(header):
    total = 0
    for offset in range(0, len(header), 2):
        if offset != 10:
            total += (header[offset] << 8) | header[offset + 1]
    while total > 0xFFFF:
        total = (total & 0xFFFF) + (total >> 16)
    return ~total & 0xFFFF


def multicast_mac(address):
    low = struct.unpack("!I", bytes(int(part) for part in address.split(".")))[0] & 0x7FFFFF
    return "01:00:5e:%02x:%02x:%02x" % (low >> 16, (low >> 8) & 0xFF, low & 0xFF)


def check_frame(raw, port):
    """Returns the list of faults of one frame."""
    faults = []
    if len(raw) < HEADER_BYTES:
        return ["%d bytes, under the 64-byte header" % len(raw)]
    payload = len(raw) - HEADER_BYTES
    ether = Ether(raw)

    # ETHERNET
    if ether.type != 0x0800:
        return ["EtherType 0x%04x" % ether.type]

    # IPV4
    ip = ether[IP]
    if ip.version != 4 or ip.ihl != 5:
        faults.append("IP version %d, IHL %d" % (ip.version, ip.ihl))
    if ip.tos != 0:
        faults.append("TOS %d" % ip.tos)
    if ip.len != 50 + payload:
        faults.append("IP total length %d for %d payload bytes" % (ip.len, payload))
    if ip.id != 0:
        faults.append("identification %d" % ip.id)
    if int(ip.flags) != 0x2 or ip.frag != 0:
        faults.append("flags %s, fragment offset %d" % (ip.flags, ip.frag))
    if ip.proto != 17:
        faults.append("protocol %d" % ip.proto)
    if ip.chksum != ip_checksum(raw[14:34]):
        faults.append("header checksum 0x%04x, expected 0x%04x" % (ip.chksum, ip_checksum(raw[14:34])))

    # UDP
    udp = ether[UDP]
    if udp.sport != port or udp.dport != port:
        faults.append("UDP ports %d and %d" % (udp.sport, udp.dport))
    if udp.len != 30 + payload:
        faults.append("UDP length %d for %d payload bytes" % (udp.len, payload))
    if udp.chksum != 0:
        faults.append("UDP checksum 0x%04x" % udp.chksum)

    # TRANSPORT HEADER
    opcode, flags, group, child, level, reserved0 = raw[42:48]
    psn = int.from_bytes(raw[48:51], "big")
    reserved1 = raw[51]
    length = int.from_bytes(raw[52:54], "big")
    bitmap = int.from_bytes(raw[54:62], "big")
    reserved2 = int.from_bytes(raw[62:64], "big")
    if opcode in GROUP_OPCODES:
        if not ip.dst.startswith(tuple("%d." % first for first in range(224, 240))):
            faults.append("%s to unicast %s" % (GROUP_OPCODES[opcode], ip.dst))
        elif ether.dst.lower() != multicast_mac(ip.dst):
            faults.append("destination MAC %s for group %s" % (ether.dst, ip.dst))
    elif opcode not in PARENT_OPCODES:
        faults.append("opcode %d" % opcode)
    if flags & ~0x7:
        faults.append("flags 0x%02x" % flags)
    if flags & 0x1 and opcode != 5:
        faults.append("RELEASED outside a CONFIRM")
    if flags & 0x2 and opcode != 1:
        faults.append("LAST outside a DATA")
    if flags & 0x4 and opcode != 4:
        faults.append("PARTIAL outside an ACK")
    if group > 15 or child > 7 or level > 15:
        faults.append("group %d, child %d, level %d" % (group, child, level))
    if reserved0 or reserved1 or reserved2:
        faults.append("reserved bytes set")
    if length != payload:
        faults.append("payload length field %d for %d bytes" % (length, payload))
    if length > PAYLOAD_MAX:
        faults.append("payload of %d bytes" % length)
    if opcode not in (1, 2) and payload:
        faults.append("control frame with %d payload bytes" % payload)
    if opcode in BLOCK_OPCODES:
        if psn % 64:
            faults.append("block base 0x%06x not a multiple of 64" % psn)
        if bitmap == 0:
            faults.append("empty bitmap")
    elif bitmap:
        faults.append("bitmap 0x%016x outside NACK and CONFIRM" % bitmap)
    return faults


def main():
    parser = argparse.ArgumentParser(
        description="Checks every frame of a capture against the wire format of doc/interface.rst.")
    parser.add_argument("capture", help="pcap file written by the testbench")
    parser.add_argument("--port", type=lambda text: int(text, 0), default=UDP_PORT_DEFAULT,
                        help="UDP port of every frame (default 0x%04X)" % UDP_PORT_DEFAULT)
    arguments = parser.parse_args()

    frames = 0
    failed = 0
    with PcapReader(arguments.capture) as capture:
        for packet in capture:
            frames += 1
            faults = check_frame(bytes(packet), arguments.port)
            if faults:
                failed += 1
                if failed <= 20:
                    print("frame %d: %s" % (frames, "; ".join(faults)))
    if frames == 0:
        print("%s holds no frame" % arguments.capture)
        failed = max(failed, 1)
    print("%d passed, %d failed" % (frames - failed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
