#!/usr/bin/env python3
# ============================================================================
# ptp_frames.py: frame sets for the top-level testbench
# ============================================================================
"""Writes one text file per frame set. Each line holds a frame name and the
frame bytes in hex, FCS included."""

import argparse
import os
import struct
import zlib

from scapy.layers.inet import IP, IPOption, TCP, UDP
from scapy.layers.inet6 import IPv6, IPv6ExtHdrDestOpt, IPv6ExtHdrHopByHop, PadN
from scapy.layers.l2 import ARP, Dot1Q, Ether
from scapy.packet import Raw

# ----------------------------------------------------------------------------
# PTP messages
# ----------------------------------------------------------------------------
SYNC = 0
DELAY_REQ = 1
PDELAY_REQ = 2
PDELAY_RESP = 3
FOLLOW_UP = 8
DELAY_RESP = 9
PDELAY_RESP_FOLLOW_UP = 10
ANNOUNCE = 11
SIGNALING = 12
MANAGEMENT = 13

EVENT_TYPES = (SYNC, DELAY_REQ, PDELAY_REQ, PDELAY_RESP)
TYPE_NAMES = {
    SYNC: "sync",
    DELAY_REQ: "delay_req",
    PDELAY_REQ: "pdelay_req",
    PDELAY_RESP: "pdelay_resp",
    FOLLOW_UP: "follow_up",
    DELAY_RESP: "delay_resp",
    PDELAY_RESP_FOLLOW_UP: "pdelay_resp_fu",
    ANNOUNCE: "announce",
    SIGNALING: "signaling",
    MANAGEMENT: "management",
}
BODY_LENGTH = {
    SYNC: 10,
    DELAY_REQ: 10,
    PDELAY_REQ: 20,
    PDELAY_RESP: 20,
    FOLLOW_UP: 10,
    DELAY_RESP: 20,
    PDELAY_RESP_FOLLOW_UP: 20,
    ANNOUNCE: 30,
    SIGNALING: 10,
    MANAGEMENT: 14,
}

PTP_MAC = "01:1b:19:00:00:00"
HOST_MAC = "02:00:5e:10:00:01"
PTP_IP4 = "224.0.1.129"
HOST_IP4 = "192.0.2.17"
PTP_IP6 = "ff0e::181"
HOST_IP6 = "2001:db8::17"
TPID_CTAG = 0x8100
TPID_STAG = 0x88A8
EVENT_PORT = 319
GENERAL_PORT = 320


def ptp_message(msg_type,
                seq_id=1,
                domain=24,
                two_step=False,
                correction=0,
                origin=(0, 0),
                version=2,
                length=None,
                body=None):
    """PTP header plus body, with messageLength covering both."""
    if body is None:
        sec, nsec = origin
        body = struct.pack(">HIL", sec >> 32, sec & 0xFFFFFFFF, nsec)
        body += bytes(range(0x40, 0x40 + BODY_LENGTH[msg_type] - 10))
    if length is None:
        length = 34 + len(body)
    flags = 0x0200 if two_step else 0x0000
    header = struct.pack(">BBHBBHqIQHHBb", msg_type, version, length, domain,
                         0, flags, correction, 0, 0x0011_22FF_FE33_4455,
                         0x0001, seq_id, 0, 0)
    return header + body


def with_fcs(frame, bad=False):
    crc = zlib.crc32(frame) & 0xFFFFFFFF
    if bad:
        crc ^= 0x0000_1000
    return frame + struct.pack("<I", crc)


def padded(frame, minimum=60):
    return frame + bytes(max(0, minimum - len(frame)))


def l2_frame(message, vlans=0):
    layers = Ether(dst=PTP_MAC, src=HOST_MAC)
    for tag in range(vlans):
        layers = layers / Dot1Q(vlan=100 + tag)
    frame = bytes(layers / Raw(message))
    # set the EtherType of the innermost header to PTP
    position = 12 + 4 * vlans
    frame = frame[:position] + b"\x88\xf7" + frame[position + 2:]
    return padded(frame)


def udp4_frame(message,
               port=EVENT_PORT,
               options=b"",
               checksum=None,
               flags=0,
               frag=0,
               trailer=b""):
    ip_options = [IPOption(options)] if options else []
    packet = IP(src=HOST_IP4, dst=PTP_IP4, ttl=1, flags=flags, frag=frag, options=ip_options)
    packet = packet / UDP(sport=EVENT_PORT, dport=port) / Raw(message + trailer)
    frame = bytes(Ether(dst="01:00:5e:00:01:81", src=HOST_MAC) / packet)
    if checksum is not None:
        udp_start = 14 + 20 + len(options)
        frame = frame[:udp_start + 6] + struct.pack(">H", checksum) + frame[udp_start + 8:]
    return padded(frame)


def tagged(dst, tpids, ether_type):
    """Ethernet header with one 802.1Q or 802.1ad tag per TPID, outermost first."""
    if not tpids:
        return Ether(dst=dst, src=HOST_MAC, type=ether_type)
    layers = Ether(dst=dst, src=HOST_MAC, type=tpids[0])
    for index, tpid in enumerate(tpids):
        inner = tpids[index + 1] if index + 1 < len(tpids) else ether_type
        layers = layers / Dot1Q(vlan=100 + index, prio=index, type=inner)
    return layers


def ext_header(kind, size):
    """Hop-by-hop or destination-options header of size bytes, padded by one PadN option."""
    option = PadN(optdata=bytes(size - 4))
    if kind == "hop":
        return IPv6ExtHdrHopByHop(options=[option], autopad=0)
    return IPv6ExtHdrDestOpt(options=[option], autopad=0)


def udp6_frame(message, extra=0, hop=0, dest=0, tpids=(), port=EVENT_PORT):
    """UDP/IPv6 frame. extra bytes follow the message, the last two being the trailer."""
    filler = bytes((0x30 + k) & 0xFF for k in range(max(0, extra - 2)))
    tail = (filler + b"\x12\x34")[-extra:] if extra else b""
    packet = IPv6(src=HOST_IP6, dst=PTP_IP6, hlim=1)
    if hop:
        packet = packet / ext_header("hop", hop)
    if dest:
        packet = packet / ext_header("dest", dest)
    packet = packet / UDP(sport=EVENT_PORT, dport=port) / Raw(message + tail)
    return padded(bytes(tagged("33:33:00:00:01:81", list(tpids), 0x86DD) / packet))


def ip_option_block(words):
    """IPv4 options of exactly 4*words bytes: one NOP run closed by EOL."""
    if words == 0:
        return b""
    return b"\x01" * (4 * words - 1) + b"\x00"


# ----------------------------------------------------------------------------
# Frame sets
# ----------------------------------------------------------------------------
def set_l2_events():
    frames = []
    for msg_type in EVENT_TYPES:
        for two_step in (False, True):
            for correction in (0, 0x0000_1234_5678_9ABC, -0x10_0000):
                name = f"l2_{TYPE_NAMES[msg_type]}_{'2s' if two_step else '1s'}"
                message = ptp_message(msg_type, seq_id=len(frames) + 1, two_step=two_step,
                                      correction=correction)
                frames.append((name, with_fcs(l2_frame(message))))
    return frames


def set_udp4_events():
    frames = []
    for msg_type in EVENT_TYPES:
        for two_step in (False, True):
            for correction in (0, 0x0000_0042_0000_8000, -0x7FFF_0000):
                name = f"udp4_{TYPE_NAMES[msg_type]}_{'2s' if two_step else '1s'}"
                message = ptp_message(msg_type, seq_id=0x100 + len(frames), two_step=two_step,
                                      correction=correction)
                frames.append((name, with_fcs(udp4_frame(message))))
    return frames


def set_udp4_origin():
    """UDP/IPv4 Sync with a non-zero originTimestamp."""
    frames = []
    for origin in ((0, 1), (1, 0), (0x1234_5678_9ABC, 999_999_999)):
        message = ptp_message(SYNC, seq_id=0x300 + len(frames), two_step=True, origin=origin)
        frames.append(("udp4_sync_origin", with_fcs(udp4_frame(message))))
    return frames


def set_ipv4_options():
    frames = []
    for words in range(0, 11):
        for msg_type in (SYNC, DELAY_REQ):
            message = ptp_message(msg_type, seq_id=0x200 + len(frames), correction=words << 20)
            frames.append((f"udp4_ihl{5 + words}_{TYPE_NAMES[msg_type]}",
                           with_fcs(udp4_frame(message, options=ip_option_block(words)))))
    return frames


def set_udp_checksums():
    frames = []
    for checksum, label in ((0, "zero"), (None, "computed")):
        for msg_type in EVENT_TYPES:
            message = ptp_message(msg_type, seq_id=0x400 + len(frames), correction=0x77_0000)
            frames.append((f"udp4_csum_{label}_{TYPE_NAMES[msg_type]}",
                           with_fcs(udp4_frame(message, checksum=checksum))))
    # padding after the PTP message: the testbench tunes its last word so that
    # the updated checksum computes to zero
    message = ptp_message(SYNC, seq_id=0x4FF)
    frames.append(("udp4_csum_pad_sync", with_fcs(udp4_frame(message, trailer=b"\x00\x00"))))
    return frames


TAG_SETS = (
    ("c", (TPID_CTAG,)),
    ("s", (TPID_STAG,)),
    ("sc", (TPID_STAG, TPID_CTAG)),
    ("cc", (TPID_CTAG, TPID_CTAG)),
    ("ss", (TPID_STAG, TPID_STAG)),
)


def set_vlan_events():
    """L2 and UDP/IPv4 event messages behind one or two tags, and three tags."""
    frames = []
    for label, tpids in TAG_SETS:
        for msg_type in EVENT_TYPES:
            two_step = msg_type in (SYNC, PDELAY_RESP)
            message = ptp_message(msg_type, seq_id=0xA00 + len(frames), two_step=two_step,
                                  correction=0x0000_0102_0304_0000 * (len(frames) + 1))
            l2 = bytes(tagged(PTP_MAC, list(tpids), 0x88F7) / Raw(message))
            frames.append((f"vlan_{label}_l2_{TYPE_NAMES[msg_type]}", with_fcs(padded(l2))))
            udp = bytes(tagged("01:00:5e:00:01:81", list(tpids), 0x0800) /
                        IP(src=HOST_IP4, dst=PTP_IP4, ttl=1) /
                        UDP(sport=EVENT_PORT, dport=EVENT_PORT) / Raw(message))
            frames.append((f"vlan_{label}_udp4_{TYPE_NAMES[msg_type]}", with_fcs(padded(udp))))
    # more tags than any build recognizes
    sync = ptp_message(SYNC, seq_id=0xAFF)
    three = [TPID_STAG, TPID_CTAG, TPID_CTAG]
    frames.append(("vlan_ccc_l2_sync",
                   with_fcs(padded(bytes(tagged(PTP_MAC, three, 0x88F7) / Raw(sync))))))
    frames.append(("vlan_ccc_udp4_sync", with_fcs(padded(bytes(
        tagged("01:00:5e:00:01:81", three, 0x0800) / IP(src=HOST_IP4, dst=PTP_IP4, ttl=1) /
        UDP(sport=EVENT_PORT, dport=EVENT_PORT) / Raw(sync))))))
    return frames


def set_udp6_events():
    """UDP/IPv6 event messages with and without extension headers and trailers."""
    frames = []
    layouts = (("", 0, 0), ("_hop", 8, 0), ("_dest", 0, 16), ("_hop_dest", 16, 8), ("_max", 64, 64))
    # extra bytes after the message: 0 and 1 leave no trailer, 2 and 6 put it at an even offset
    # from the UDP header, 3 and 7 at an odd one
    for label, hop, dest in layouts:
        for extra in (0, 1, 2, 3, 6, 7):
            for msg_type in (SYNC, PDELAY_RESP):
                if label == "_max" and msg_type != SYNC:
                    continue
                message = ptp_message(msg_type, seq_id=0xB00 + len(frames), two_step=True,
                                      correction=0x0000_00AB_CDEF_0000 + len(frames))
                name = f"udp6{label}_x{extra}_{TYPE_NAMES[msg_type]}"
                frames.append((name, with_fcs(udp6_frame(message, extra, hop, dest))))
    for label, tpids in TAG_SETS[:3]:
        for extra in (0, 2, 3):
            message = ptp_message(DELAY_REQ, seq_id=0xB80 + len(frames), correction=-0x20_0000)
            frames.append((f"udp6_vlan_{label}_x{extra}_delay_req",
                           with_fcs(udp6_frame(message, extra, 8, 0, tpids))))
    # an extension header longer than 64 bytes, and the general port: not candidates
    sync = ptp_message(SYNC, seq_id=0xBFF)
    frames.append(("udp6_hop72_sync", with_fcs(udp6_frame(sync, 2, 72, 0))))
    frames.append(("udp6_port320_sync", with_fcs(udp6_frame(sync, 2, 0, 0, port=GENERAL_PORT))))
    return frames


def set_non_ptp():
    frames = []
    frames.append(("arp", with_fcs(padded(bytes(
        Ether(dst="ff:ff:ff:ff:ff:ff", src=HOST_MAC) / ARP(psrc=HOST_IP4, pdst="192.0.2.1"))))))
    frames.append(("tcp4", with_fcs(padded(bytes(
        Ether(dst=HOST_MAC, src=HOST_MAC) / IP(src=HOST_IP4, dst="192.0.2.1") /
        TCP(sport=319, dport=319) / Raw(bytes(range(64))))))))
    sync = ptp_message(SYNC, seq_id=0x500)
    frames.append(("udp4_port320_sync", with_fcs(udp4_frame(sync, port=GENERAL_PORT))))
    frames.append(("udp4_fragment_sync", with_fcs(udp4_frame(sync, flags="MF"))))
    frames.append(("udp4_offset_sync", with_fcs(udp4_frame(sync, frag=8))))
    frames.append(("l2_ptpv1_sync", with_fcs(l2_frame(ptp_message(SYNC, version=1)))))
    frames.append(("udp6_sync", with_fcs(padded(bytes(
        Ether(dst="33:33:00:00:01:81", src=HOST_MAC) / IPv6(src="2001:db8::17", dst="ff0e::181") /
        UDP(sport=EVENT_PORT, dport=GENERAL_PORT) / Raw(sync))))))
    frames.append(("long_payload", with_fcs(bytes(
        Ether(dst=HOST_MAC, src=HOST_MAC, type=0x88B5) / Raw(bytes(i & 0xFF for i in range(1500)))))))
    return frames


def set_general():
    frames = []
    for msg_type in (FOLLOW_UP, DELAY_RESP, PDELAY_RESP_FOLLOW_UP, ANNOUNCE, SIGNALING, MANAGEMENT):
        message = ptp_message(msg_type, seq_id=0x600 + len(frames), correction=0x1_0000)
        frames.append((f"l2_{TYPE_NAMES[msg_type]}", with_fcs(l2_frame(message))))
        frames.append((f"udp4_{TYPE_NAMES[msg_type]}", with_fcs(udp4_frame(message))))
    return frames


def set_runts():
    """Event messages in frames shorter than 64 bytes, and malformed lengths."""
    frames = []
    for msg_type in (SYNC, DELAY_REQ):
        message = ptp_message(msg_type, seq_id=0x700 + len(frames))
        l2 = bytes(Ether(dst=PTP_MAC, src=HOST_MAC, type=0x88F7) / Raw(message))
        frames.append((f"runt_l2_{TYPE_NAMES[msg_type]}", with_fcs(l2)))
        frames.append((f"runt_l2_cut_{TYPE_NAMES[msg_type]}", with_fcs(l2[:50])))
    short = ptp_message(SYNC, seq_id=0x7F0, length=40)
    frames.append(("malformed_l2_length", with_fcs(l2_frame(short))))
    udp = udp4_frame(ptp_message(SYNC, seq_id=0x7F1))
    # UDP length shorter than 8 + messageLength
    udp = udp[:38] + struct.pack(">H", 8 + 40) + udp[40:]
    frames.append(("malformed_udp4_length", with_fcs(udp)))
    return frames


def set_short_runts():
    """L2 runts of 17 to 20 bytes, FCS included. The FCS of a runt of 18 or 19 bytes overlaps the
    PTP header, so a free source address byte is searched until messageType and versionPTP fit."""
    frames = []
    sync = ptp_message(SYNC, seq_id=0xC00)
    for length, msg_type in ((17, SYNC), (18, SYNC), (19, DELAY_REQ), (20, SYNC), (20, FOLLOW_UP)):
        body = length - 4
        for free in range(0x10000):
            head = bytes(Ether(dst=PTP_MAC, src=f"02:00:5e:10:{free >> 8:02x}:{free & 0xFF:02x}",
                               type=0x88F7))
            message = bytes([msg_type]) + sync[1:]
            frame = with_fcs((head + message)[:body])
            if length < 18 or ((frame[14] & 0x0F) == msg_type and (frame[15] & 0x0F) == 2):
                break
        else:
            raise RuntimeError(f"no source address gives a {length}-byte candidate")
        kind = "general" if msg_type == FOLLOW_UP else "event"
        frames.append((f"runt{length}_l2_{kind}", frame))
    return frames


def set_line_rate():
    """64-byte event frames."""
    frames = []
    for msg_type in (SYNC, DELAY_REQ):
        for two_step in (False, True):
            message = ptp_message(msg_type, seq_id=0x800 + len(frames), two_step=two_step,
                                  correction=len(frames) << 16)
            frame = with_fcs(l2_frame(message))
            assert len(frame) == 64
            frames.append((f"l2_64_{TYPE_NAMES[msg_type]}", frame))
    return frames


def set_bad_fcs():
    frames = []
    for msg_type in (SYNC, PDELAY_RESP):
        message = ptp_message(msg_type, seq_id=0x900 + len(frames))
        frames.append((f"l2_badfcs_{TYPE_NAMES[msg_type]}", with_fcs(l2_frame(message), bad=True)))
        frames.append((f"udp4_badfcs_{TYPE_NAMES[msg_type]}",
                       with_fcs(udp4_frame(message), bad=True)))
    return frames


def set_tsq_events():
    """Minimum-size L2 event frames with their own domainNumber and sequenceId."""
    frames = []
    for index in range(16):
        msg_type = EVENT_TYPES[index % 4]
        message = ptp_message(msg_type, seq_id=0x1000 + 0x111 * index, domain=(37 * index) & 0xFF,
                              two_step=index % 3 == 0, correction=index << 18)
        frames.append((f"tsq_l2_{TYPE_NAMES[msg_type]}", with_fcs(l2_frame(message))))
    return frames


def set_tsq_udp6():
    """UDP/IPv6 event messages of every type without a trailer."""
    frames = []
    for msg_type in EVENT_TYPES:
        for extra, hop in ((0, 0), (1, 8)):
            message = ptp_message(msg_type, seq_id=0x2000 + len(frames), domain=0x80 + len(frames),
                                  two_step=True, correction=0x0000_0012_3400_0000)
            name = f"tsq_udp6_x{extra}_{TYPE_NAMES[msg_type]}"
            frames.append((name, with_fcs(udp6_frame(message, extra, hop))))
    return frames


def set_udp6_long():
    """UDP/IPv6 event messages whose trailer sits just before the FCS, in frames of 2,040 to 2,060
    bytes around the saturation of the line offset at 2047, and in the longest frame that the IPv6
    payload length can describe, behind two tags and both extension headers."""
    frames = []
    for length in range(2040, 2061):
        msg_type = EVENT_TYPES[length % 4]
        message = ptp_message(msg_type, seq_id=0x3000 + length, domain=length & 0xFF,
                              two_step=msg_type == SYNC, correction=0x0000_0033_0000_0000 + length)
        extra = length - 4 - len(udp6_frame(message))
        frame = with_fcs(udp6_frame(message, extra))
        assert len(frame) == length
        frames.append((f"udp6_long_{length}_{TYPE_NAMES[msg_type]}", frame))
    message = ptp_message(SYNC, seq_id=0x3FFF, domain=0x5A, correction=0x0000_0044_0000_0000)
    bare = udp6_frame(message, 0, 64, 64, (TPID_STAG, TPID_CTAG))
    extra = 0xFFFF - (len(bare) - 14 - 8 - 40)
    frame = with_fcs(udp6_frame(message, extra, 64, 64, (TPID_STAG, TPID_CTAG)))
    assert len(frame) == 14 + 8 + 40 + 0xFFFF + 4
    frames.append(("udp6_long_max_sync", frame))
    return frames


SETS = {
    "l2_events": set_l2_events,
    "udp4_events": set_udp4_events,
    "udp4_origin": set_udp4_origin,
    "ipv4_options": set_ipv4_options,
    "udp_checksums": set_udp_checksums,
    "non_ptp": set_non_ptp,
    "general": set_general,
    "runts": set_runts,
    "line_rate": set_line_rate,
    "bad_fcs": set_bad_fcs,
    "short_runts": set_short_runts,
    "vlan_events": set_vlan_events,
    "udp6_events": set_udp6_events,
    "tsq_events": set_tsq_events,
    "tsq_udp6": set_tsq_udp6,
    "udp6_long": set_udp6_long,
}


def write_sets(sets, description):
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("--out", required=True, help="folder for the frame files")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    for name, build in sets.items():
        with open(os.path.join(args.out, name + ".txt"), "w", encoding="ascii") as handle:
            for frame_name, frame in build():
                handle.write(f"{frame_name} {frame.hex()}\n")


def main():
    write_sets(SETS, __doc__)


if __name__ == "__main__":
    main()
