#!/usr/bin/env python3
import argparse
import os
import struct

from scapy.layers.inet import IP, UDP
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import Dot1Q, Ether

# TESTBENCH ADDRESSES, by instance
ADDRESSES = {
    "a": ("02:00:5e:00:00:0a", "10.0.0.1", "2001:db8::1"),
    "b": ("02:00:5e:00:00:0b", "10.0.0.2", "2001:db8::2"),
}

# SETUP OF THE RECEIVING INSTANCE (B unless --local a) AND ITS PEER
LOCAL_MAC, LOCAL_IP4, LOCAL_IP6 = ADDRESSES["b"]
PEER_MAC, PEER_IP4, PEER_IP6 = ADDRESSES["a"]
UDP_DPORT = 4791

LIVE_QPN = 1  # connected pair, RTS on both sides
LIVE_GEN = 3
LIVE_PSN = 0x001000  # first PSN expected by B
NONE_QPN = 100  # never created
RESET_QPN = 101  # created and left in RESET, generation 1
MTU_QPNS = (102, 103, 104)  # RTS on B only, MTU 4,096
MTU_GEN = 3
MTU_PSN = 0x002000
MTU_RQPN = 3000
DATA_RKEY = (1 << 14) | 1  # tag 1, MR 1
DATA_VA = 0x0000_4000_7F00_0000  # inside the data region, never predicted

OP_WRITE, OP_WRITE_IMM, OP_SEND, OP_READ_REQ, OP_READ_RESP, OP_ACK = range(6)

CAUSES = {
    "MAC_ERR": 1, "RUNT": 2, "ETHERTYPE": 3, "VLAN": 4, "DST_ADDR": 5, "IP4_CSUM": 6,
    "IP_HDR": 7, "IP_LEN": 8, "UDP_LEN": 9, "UDP_PORT": 10, "TH_HDR": 11, "CRC": 12,
    "QPN_RANGE": 14, "QP_STATE": 15, "GEN": 16, "SRC": 17, "PSN_WINDOW": 18, "PAY_MTU": 23,
}


# CRC-32C
def crc32c(data):
    crc = 0xFFFFFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (0x82F63B78 if crc & 1 else 0)
    return crc ^ 0xFFFFFFFF


# TRANSPORT HEADER
def transport(opcode, dqpn, dgen, psn, payload, path=3, moff=0, mlen=None, flags=1, version=1):
    if mlen is None:
        mlen = moff + len(payload)
    base = struct.pack(">BBBB", version, opcode, flags, path)
    base += dqpn.to_bytes(3, "big") + bytes([dgen])
    base += psn.to_bytes(3, "big") + b"\0" + (0).to_bytes(3, "big") + b"\0"
    base += struct.pack(">II", moff, mlen)
    if opcode in (OP_WRITE, OP_WRITE_IMM, OP_READ_REQ):
        base += struct.pack(">QI", DATA_VA + moff, DATA_RKEY)
    if opcode == OP_WRITE_IMM:
        base += struct.pack(">I", 0x1234_5678)
    return base + payload


def with_crc(body):
    return body + struct.pack("<I", crc32c(body))


def sport(qpn, path=3):
    return 0xC000 | ((qpn & 0x1FF) << 5) | path


def pattern(length, seed):
    return bytes((seed * 7 + i * 13) & 0xFF for i in range(length))


# OUTER FRAMES
def frame_ip4(body, qpn_src=LIVE_QPN, src=None, dst=None, dmac=None, **ip_fields):
    src = src or PEER_IP4
    dst = dst or LOCAL_IP4
    dmac = dmac or LOCAL_MAC
    packet = (Ether(dst=dmac, src=PEER_MAC, type=0x0800)
              / IP(src=src, dst=dst, tos=2, id=0, flags="DF", ttl=64, **ip_fields)
              / UDP(sport=sport(qpn_src), dport=UDP_DPORT, chksum=0) / body)
    return bytearray(bytes(packet))


def frame_ip6(body, dst=None):
    dst = dst or LOCAL_IP6
    packet = (Ether(dst=LOCAL_MAC, src=PEER_MAC, type=0x86DD)
              / IPv6(src=PEER_IP6, dst=dst, tc=2, fl=0, hlim=64, nh=17)
              / UDP(sport=sport(LIVE_QPN), dport=UDP_DPORT, chksum=0) / body)
    return bytearray(bytes(packet))


def ip4_checksum(header):
    total = sum(struct.unpack(f">{len(header) // 2}H", bytes(header)))
    while total > 0xFFFF:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def fix_ip4(frame, l3=14):
    ihl = (frame[l3] & 0xF) * 4
    frame[l3 + 10:l3 + 12] = b"\0\0"
    frame[l3 + 10:l3 + 12] = struct.pack(">H", ~ip4_checksum(frame[l3:l3 + ihl]) & 0xFFFF)
    return frame


def put16(frame, offset, value):
    frame[offset:offset + 2] = struct.pack(">H", value & 0xFFFF)
    return frame


# A frame that B would drop as PSN_WINDOW or QP_STATE if it passed the parser,
# so a parser that lets a defect through shows in the counters and never writes.
def base(index, payload_len=64):
    payload = pattern(payload_len, index)
    if index % 2:
        body = transport(OP_WRITE, NONE_QPN, 1, LIVE_PSN + index, payload)
    else:
        body = transport(OP_WRITE, LIVE_QPN, LIVE_GEN, (LIVE_PSN + 0x800000 + index) & 0xFFFFFF, payload)
    return frame_ip4(with_crc(body))


def good_write(dqpn, dgen, psn, payload_len=64, seed=0, **outer):
    body = transport(OP_WRITE, dqpn, dgen, psn, pattern(payload_len, seed), mlen=0x10000)
    return frame_ip4(with_crc(body), **outer)


def with_options(frame, option_words):
    grown = frame[:34] + bytearray(4 * option_words) + frame[34:]
    grown[14] = 0x45 + option_words
    put16(grown, 16, len(grown) - 14)
    return fix_ip4(grown)


def stacked(frame, tags):
    tag = bytes(Dot1Q(vlan=100, type=0x0800))[:2]
    inserted = b"".join(b"\x81\x00" + tag for _ in range(tags))
    return frame[:12] + bytearray(inserted) + frame[12:]


def bad_checksum(frame, variant):
    good = struct.unpack(">H", bytes(frame[24:26]))[0]
    bad = (good ^ 0x0100, 0x0000 if good not in (0x0000, 0xFFFF) else 0x1234, good ^ 0x8001)[variant]
    put16(frame, 24, bad)
    assert ip4_checksum(frame[14:34]) != 0xFFFF
    return frame


def short_header(opcode, header_len, index):
    body = transport(opcode, NONE_QPN, 1, LIVE_PSN + index, b"", flags=1)[:header_len]
    if opcode == OP_ACK:
        body = transport(OP_ACK, NONE_QPN, 1, LIVE_PSN, b"", flags=0)[:24]
        body += bytes(8) + b"\0\0\x01\0" + bytes(header_len - 36)
    return frame_ip4(with_crc(body))


def bad_crc(index, variant):
    frame = base(index)
    if variant == 0:
        frame[-20] ^= 0x04
    elif variant == 1:
        frame[-1] ^= 0x80
    else:
        frame[-4:] = frame[-4:][::-1]
    return frame


# DEFECT CLASSES
def build():
    cases = []

    def add(name, cause, frame, tuser=0):
        cases.append((name, cause, bytes(frame), tuser))

    for i in range(3):
        add(f"mac_err_{i}", "MAC_ERR", base(i, (64, 600, 1500)[i]), tuser=1)
    for i, length in enumerate((1, 13, 30, 40)):
        add(f"runt_{i}", "RUNT", base(i)[:length])
    for i, ethertype in enumerate((0x0806, 0x88B5, 0x86DE, 0x0000)):
        add(f"ethertype_{i}", "ETHERTYPE", put16(base(i), 12, ethertype))
    for i, tags in enumerate((2, 2, 3)):
        add(f"vlan_{i}", "VLAN", stacked(base(i), tags))
    for i, dmac in enumerate((PEER_MAC, "ff:ff:ff:ff:ff:ff", "02:00:5e:00:00:8b")):
        add(f"dst_mac_{i}", "DST_ADDR", good_write(NONE_QPN, 1, LIVE_PSN, seed=i, dmac=dmac))
    for i, dst in enumerate((PEER_IP4, "10.0.0.3", "255.255.255.255")):
        add(f"dst_ip_{i}", "DST_ADDR", good_write(NONE_QPN, 1, LIVE_PSN, seed=i, dst=dst))
    add("dst_ip6_0", "DST_ADDR",
        frame_ip6(with_crc(transport(OP_WRITE, NONE_QPN, 1, LIVE_PSN, pattern(64, 9))), dst="2001:db8::3"))
    for i in range(3):
        add(f"ip4_csum_{i}", "IP4_CSUM", bad_checksum(base(i), i))
    for i, words in enumerate((1, 3, 10)):
        add(f"ip_options_{i}", "IP_HDR", with_options(base(i), words))
    for i, field in enumerate((0x6000, 0x4064, 0x2001)):
        add(f"ip_fragment_{i}", "IP_HDR", fix_ip4(put16(base(i), 20, field)))
    for i, version in enumerate((5, 6, 0)):
        frame = base(i)
        frame[14] = (version << 4) | 5
        add(f"ip_version_{i}", "IP_HDR", fix_ip4(frame))
    frame = frame_ip6(with_crc(transport(OP_WRITE, NONE_QPN, 1, LIVE_PSN, pattern(64, 8))))
    frame[14] = 0x40 | (frame[14] & 0x0F)
    add("ip_version_3", "IP_HDR", frame)
    for i, delta in enumerate((-1, -4, -20)):
        frame = base(i)
        add(f"ip_len_{i}", "IP_LEN", fix_ip4(put16(frame, 16, len(frame) - 14 + delta)))
    for i, delta in enumerate((1, -4, None)):
        frame = base(i)
        add(f"udp_len_{i}", "UDP_LEN", put16(frame, 38, 8 if delta is None else len(frame) - 34 + delta))
    for i, port in enumerate((4790, 4792, 53)):
        add(f"udp_port_{i}", "UDP_PORT", put16(base(i), 36, port))
    for i, version in enumerate((0, 2, 0xFF)):
        body = transport(OP_WRITE, NONE_QPN, 1, LIVE_PSN + i, pattern(64, i), version=version)
        add(f"th_version_{i}", "TH_HDR", frame_ip4(with_crc(body)))
    for i, opcode in enumerate((9, 15, 0x80)):
        body = transport(OP_WRITE, NONE_QPN, 1, LIVE_PSN + i, pattern(64, i))
        body = body[:1] + bytes([opcode]) + body[2:]
        add(f"th_opcode_{i}", "TH_HDR", frame_ip4(with_crc(body)))
    for i, (opcode, length) in enumerate(((OP_WRITE, 24), (OP_READ_REQ, 36), (OP_WRITE_IMM, 36), (OP_ACK, 40))):
        add(f"th_short_{i}", "RUNT", short_header(opcode, length, i))
    for i in range(3):
        add(f"crc_{i}", "CRC", bad_crc(i, i))
    for i, (qpn, length) in enumerate(zip(MTU_QPNS, (4097, 4160, 6000))):
        add(f"pay_over_4096_{i}", "TH_HDR", good_write(qpn, MTU_GEN, MTU_PSN + 5, length, i, qpn_src=MTU_RQPN + i))

    # frames that pass the parser
    for i in range(3):
        add(f"qp_none_{i}", "QP_STATE", good_write(NONE_QPN, 1, LIVE_PSN + i, seed=i))
    for i in range(2):
        add(f"qp_reset_{i}", "QP_STATE", good_write(RESET_QPN, 1, LIVE_PSN + i, seed=i))
    for i, gen in enumerate((LIVE_GEN + 1, LIVE_GEN - 1, LIVE_GEN ^ 0x80)):
        add(f"gen_{i}", "GEN", good_write(LIVE_QPN, gen, LIVE_PSN + i, seed=i))
    for i, qpn in enumerate((4096, 5000, 0xFFFFFF)):
        add(f"qpn_range_{i}", "QPN_RANGE", good_write(qpn, 0, LIVE_PSN, seed=i))
    for i, src in enumerate(("10.0.0.9", "10.0.1.1", LOCAL_IP4)):
        add(f"src_{i}", "SRC", good_write(LIVE_QPN, LIVE_GEN, LIVE_PSN + i, seed=i, src=src))
    for i, offset in enumerate((256, 0x800000, -300)):
        add(f"psn_window_{i}", "PSN_WINDOW", good_write(LIVE_QPN, LIVE_GEN, (LIVE_PSN + offset) & 0xFFFFFF, seed=i))
    return cases


# OUTPUT
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=os.path.join(os.path.dirname(os.path.abspath(__file__)), "frames"))
    parser.add_argument("--local", choices=sorted(ADDRESSES), default="b",
                        help="instance that receives the frames; its peer is the other one")
    args = parser.parse_args()
    global LOCAL_MAC, LOCAL_IP4, LOCAL_IP6, PEER_MAC, PEER_IP4, PEER_IP6
    LOCAL_MAC, LOCAL_IP4, LOCAL_IP6 = ADDRESSES[args.local]
    PEER_MAC, PEER_IP4, PEER_IP6 = ADDRESSES["b" if args.local == "a" else "a"]
    os.makedirs(args.out, exist_ok=True)
    cases = build()
    with open(os.path.join(args.out, "manifest.txt"), "w") as manifest:
        manifest.write("# generated by dv/tests/cases/gen_frames.py, frames.hex holds the bytes in this order\n")
        manifest.write("# name bytes tuser cause_id cause\n")
        for name, cause, frame, tuser in cases:
            manifest.write(f"{name} {len(frame)} {tuser} {CAUSES[cause]} {cause}\n")
    with open(os.path.join(args.out, "frames.hex"), "w") as hexfile:
        hexfile.write("// generated by dv/tests/cases/gen_frames.py, one frame a line\n")
        for _, _, frame, _ in cases:
            hexfile.write(" ".join(f"{byte:02x}" for byte in frame) + "\n")
    print(f"{len(cases)} frames in {len({case[1] for case in cases})} causes")


if __name__ == "__main__":
    main()
