#!/usr/bin/env python3
# ============================================================================
# sweep_frames.py: layout, length and checksum sweep frame sets
# ============================================================================
"""Writes the frame sets of the sweep tests, one text file per set, in the
format of ptp_frames.py."""

import os
import struct
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

# pylint: disable=wrong-import-position
from ptp_frames import (DELAY_REQ, EVENT_PORT, HOST_IP4, PTP_IP4, PTP_MAC, SYNC, TPID_CTAG,
                        TPID_STAG, ext_header, ip_option_block, ptp_message, tagged, with_fcs,
                        write_sets)
from scapy.layers.inet import IP, IPOption, UDP
from scapy.layers.inet6 import IPv6
from scapy.packet import Raw

HOST_IP6 = "2001:db8::17"
PTP_IP6 = "ff0e::181"
EXT_SIZES = (8, 16, 24, 32, 40, 48, 56, 64)

TAGS = {
    "t0": (),
    "c": (TPID_CTAG,),
    "s": (TPID_STAG,),
    "sc": (TPID_STAG, TPID_CTAG),
    "cc": (TPID_CTAG, TPID_CTAG),
    "ss": (TPID_STAG, TPID_STAG),
}


# ----------------------------------------------------------------------------
# Layouts
# ----------------------------------------------------------------------------
class Layout:
    """One frame layout: class, tags and header sizes."""

    def __init__(self, cls, tags, words=0, hop=0, dest=0):
        self.cls = cls
        self.tags = tags
        self.words = words
        self.hop = hop
        self.dest = dest

    def name(self):
        if self.cls == "l2":
            core = "l2"
        elif self.cls == "udp4":
            core = f"udp4_ihl{5 + self.words}"
        else:
            core = f"h{self.hop}_d{self.dest}"
        # udp6_ and vlan_ names make the testbench demand a good UDP checksum in and out
        if self.cls == "udp6":
            return f"udp6_{self.tags}_{core}"
        if self.tags != "t0":
            return f"vlan_{self.tags}_{core}"
        return core

    def build(self, message, extra=0, trailer=None):
        """Frame without FCS and without Ethernet padding. extra bytes follow the message inside
        the UDP payload, the last two being the UDP/IPv6 trailer. On L2 they are zeros inside
        the message, because a decoder takes some runs of Ethernet padding for a trailer."""
        filler = bytes((0x61 + k) & 0xFF for k in range(extra))
        if self.cls == "udp6" and extra >= 2 and trailer is not None:
            filler = filler[:-2] + struct.pack(">H", trailer)
        tpids = list(TAGS[self.tags])
        if self.cls == "l2":
            grown = message[:2] + struct.pack(">H", len(message) + extra) + message[4:] + bytes(extra)
            return bytes(tagged(PTP_MAC, tpids, 0x88F7) / Raw(grown))
        if self.cls == "udp4":
            options = ip_option_block(self.words)
            ip_options = [IPOption(options)] if options else []
            packet = IP(src=HOST_IP4, dst=PTP_IP4, ttl=1, options=ip_options)
            packet = packet / UDP(sport=EVENT_PORT, dport=EVENT_PORT) / Raw(message + filler)
            return bytes(tagged("01:00:5e:00:01:81", tpids, 0x0800) / packet)
        packet = IPv6(src=HOST_IP6, dst=PTP_IP6, hlim=1)
        if self.hop:
            packet = packet / ext_header("hop", self.hop)
        if self.dest:
            packet = packet / ext_header("dest", self.dest)
        packet = packet / UDP(sport=EVENT_PORT, dport=EVENT_PORT) / Raw(message + filler)
        return bytes(tagged("33:33:00:00:01:81", tpids, 0x86DD) / packet)


def sized(frame, length):
    """Ethernet padding up to length bytes with the FCS, and at least to 64."""
    target = max(64, length) - 4
    return with_fcs(frame + bytes(max(0, target - len(frame))))


def every_layout():
    layouts = []
    for tags in TAGS:
        layouts.append(Layout("l2", tags))
        for words in range(11):
            layouts.append(Layout("udp4", tags, words=words))
        full = tags == "t0"
        for hop in (0,) + EXT_SIZES:
            for dest in (0,) + EXT_SIZES:
                if full or hop == 0 or dest == 0 or (hop, dest) == (64, 64):
                    layouts.append(Layout("udp6", tags, hop=hop, dest=dest))
    return layouts


def message(seq_id, correction=0x0000_0123_4567_0000):
    return ptp_message(SYNC, seq_id=seq_id & 0xFFFF, correction=correction)


# ----------------------------------------------------------------------------
# Frame sets
# ----------------------------------------------------------------------------
def set_layouts():
    """Every layout once, UDP/IPv6 with the trailer at an even or an odd offset."""
    frames = []
    for index, layout in enumerate(every_layout()):
        extra = 2 + index % 2 if layout.cls == "udp6" else 0
        suffix = f"_x{extra}" if layout.cls == "udp6" else ""
        frame = layout.build(message(0x5000 + index), extra, 0x1234)
        frames.append((layout.name() + suffix, sized(frame, 0)))
    return frames


# the PTP header starts at 2 and at 6 modulo 8 in each class
LENGTH_LAYOUTS = (
    Layout("l2", "t0"),
    Layout("l2", "c"),
    Layout("l2", "sc"),
    Layout("udp4", "t0"),
    Layout("udp4", "t0", words=1),
    Layout("udp4", "s"),
    Layout("udp4", "c", words=1),
    Layout("udp4", "sc", words=10),
    Layout("udp6", "t0"),
    Layout("udp6", "c", hop=8, dest=8),
    Layout("udp6", "sc", hop=64, dest=64),
)


def grown(layout, seq_id, length):
    """The layout at length bytes with the FCS, grown inside its payload."""
    bare = layout.build(message(seq_id), 2 if layout.cls == "udp6" else 0)
    extra = max(0, length - 4 - len(bare)) + (2 if layout.cls == "udp6" else 0)
    frame = sized(layout.build(message(seq_id), extra, 0x8000 + length), length)
    assert len(frame) == length
    return (f"{layout.name()}_len{length}", frame)


def set_lengths():
    """Each layout at sixteen lengths from its shortest, so that the frame ends in every lane at
    two distances from the fields, and at eight lengths around 1,518 and 2,048 bytes. The UDP/IPv6
    trailer sits just before the FCS, and beyond line offset 2047 in the longest of them."""
    frames = []
    for index, layout in enumerate(LENGTH_LAYOUTS):
        shortest = max(64, len(layout.build(message(0), 2 if layout.cls == "udp6" else 0)) + 4)
        lengths = [shortest + k for k in range(16)]
        lengths += [1514 + k for k in range(8)] + [2044 + k for k in range(8)]
        for length in lengths:
            frames.append(grown(layout, 0x6000 + 0x40 * index + len(frames), length))
    return frames


def set_long():
    """The longest accepted frames, 16,376 to 16,383 bytes, on L2 and UDP/IPv6."""
    frames = []
    for layout in (Layout("l2", "t0"), Layout("udp6", "t0", hop=8)):
        for length in range(16376, 16384):
            frames.append(grown(layout, 0x7000 + length, length))
    return frames


def set_checksum_pads():
    """UDP/IPv4 frames with a two-byte pad after the message, for the testbench to tune the
    checksum: every IHL untagged, and three IHLs behind each tag set. The names carry no vlan_
    prefix, because some of them are sent with a zero checksum."""
    frames = []
    for tags in TAGS:
        for words in range(11) if tags == "t0" else (0, 1, 10):
            layout = Layout("udp4", tags, words=words)
            frame = layout.build(message(0x7800 + len(frames), 0), 2)
            frames.append((f"udp4_{tags}_ihl{5 + words}_pad", sized(frame, 0)))
    return frames


def set_trailers():
    """UDP/IPv6 frames of each extension-header layout with the trailer at an even and an odd
    offset, behind no, one and two tags."""
    frames = []
    for tags in ("t0", "s", "sc"):
        for hop, dest in ((0, 0), (8, 0), (0, 8), (24, 40), (64, 64), (56, 16)):
            for extra in (2, 3, 6, 7):
                layout = Layout("udp6", tags, hop=hop, dest=dest)
                frame = layout.build(message(0x7900 + len(frames)), extra, 0x1234)
                frames.append((f"{layout.name()}_x{extra}", sized(frame, 0)))
    return frames


def set_shortest():
    """Each layout at its shortest length, two message types, for line-rate runs."""
    frames = []
    picks = [layout for layout in every_layout()
             if layout.cls != "udp6" or layout.hop in (0, 8, 64) and layout.dest in (0, 8, 64)]
    for index, layout in enumerate(picks):
        msg = ptp_message(DELAY_REQ if index % 2 else SYNC, seq_id=0x7A00 + index)
        extra = 2 if layout.cls == "udp6" else 0
        frames.append((f"{layout.name()}_min", sized(layout.build(msg, extra, 0xFFFE), 0)))
    return frames


SETS = {
    "sweep_layouts": set_layouts,
    "sweep_lengths": set_lengths,
    "sweep_long": set_long,
    "sweep_checksum_pads": set_checksum_pads,
    "sweep_trailers": set_trailers,
    "sweep_shortest": set_shortest,
}


def main():
    write_sets(SETS, __doc__)


if __name__ == "__main__":
    main()
