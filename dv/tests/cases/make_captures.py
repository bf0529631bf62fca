#!/usr/bin/env python3
import argparse
import pathlib
import sys

try:
    from scapy.all import (
        ICMP,
        IP,
        SCTP,
        TCP,
        UDP,
        Dot1Q,
        Ether,
        ICMPv6EchoRequest,
        IPOption_EOL,
        IPOption_NOP,
        IPv6,
        IPv6ExtHdrDestOpt,
        IPv6ExtHdrFragment,
        IPv6ExtHdrHopByHop,
        IPv6ExtHdrRouting,
        PadN,
        PcapWriter,
        Raw,
        SCTPChunkData,
    )
    from scapy.layers.ipsec import AH
except ImportError:
    sys.exit("make_captures: Scapy is not installed (python3 -m pip install scapy)")

# CLASSES
NONE = 0
TRUNCATED = 1
BAD_VERSION = 2
BAD_IHL = 3
LENGTH_MISMATCH = 4
CHAIN_PAST_WINDOW = 5
NON_FIRST_FRAGMENT = 6
NOT_IP = 7

# WIRE CONSTANTS
ETHERTYPE_IPV4 = 0x0800
ETHERTYPE_IPV6 = 0x86DD
TPID = {"c": 0x8100, "s": 0x88A8}
TAG_SETS = {"untagged": "", "c": "c", "s": "s", "sc": "sc", "cc": "cc"}
EXT_CODE = {"hbh": 0, "rt": 43, "frag": 44, "ah": 51, "dst": 60}
PROTO = {"tcp": 6, "udp": 17, "icmp": 1, "icmpv6": 58, "exp": 253, "nonext": 59, "sctp": 132}
DST_MAC = "02:00:00:00:00:01"
SRC_MAC = "02:00:00:00:00:02"
MIN_FRAME = 60
TIME_BASE = 1_700_000_000


class Case:
    def __init__(self, serial, name, exc_class, frame):
        self.serial = serial
        self.name = name
        self.exc_class = exc_class
        self.frame = frame


class Capture:
    def __init__(self, name):
        self.name = name
        self.cases = []

    def add(self, name, exc_class, frame):
        self.cases.append(Case(len(self.cases) + 1, name, exc_class, frame))


serial = 0


def next_serial():
    global serial
    serial += 1
    return serial


# LAYERS
def ethernet(tags, ether_type):
    types = [TPID[tag] for tag in tags] + [ether_type]
    frame = Ether(dst=DST_MAC, src=SRC_MAC, type=types[0])
    for position in range(len(tags)):
        frame = frame / Dot1Q(vlan=100 + position, type=types[position + 1])
    return frame


def ipv4_layer(number, proto, **fields):
    return IP(src=f"10.{number // 250}.{number % 250}.1", dst=f"192.168.{number % 250}.{200 - number % 100}",
              proto=proto, id=number, ttl=64, **fields)


def ipv6_layer(number, next_header, **fields):
    return IPv6(src=f"2001:db8:{number:x}::a{number % 16:x}", dst=f"fd00:{number:x}:8000::{number + 1:x}",
                nh=next_header, hlim=64, **fields)


def upper_layer(kind, number, payload):
    fill = Raw(bytes((number + index) % 256 for index in range(payload))) if payload else None
    if kind == "tcp":
        layer = TCP(sport=0x8000 + 7 * number, dport=1024 + number, seq=number, flags="S")
    elif kind == "udp":
        layer = UDP(sport=0xC000 + 3 * number, dport=2048 + number)
    elif kind == "icmp":
        layer = ICMP(type=8, code=number % 4, id=number, seq=1)
    elif kind == "icmpv6":
        layer = ICMPv6EchoRequest(code=number % 4, id=number, seq=1)
    elif kind == "sctp":
        return SCTP(sport=5000 + number, dport=6000 + number, tag=number) / SCTPChunkData(tsn=number, data=fill.load)
    else:
        return fill
    return layer / fill if fill else layer


def ext_layer(kind, next_header, size, frag_offset=0, number=0):
    if kind in ("hbh", "dst"):
        header = IPv6ExtHdrHopByHop if kind == "hbh" else IPv6ExtHdrDestOpt
        return header(nh=next_header, len=size // 8 - 1, autopad=0, options=[PadN(optdata=b"\x00" * (size - 4))])
    if kind == "rt":
        return IPv6ExtHdrRouting(nh=next_header, len=size // 8 - 1, type=0, segleft=0,
                                 addresses=["2001:db8::%x" % index for index in range((size - 8) // 16)])
    if kind == "frag":
        return IPv6ExtHdrFragment(nh=next_header, offset=frag_offset, m=1, id=number)
    return AH(nh=next_header, payloadlen=size // 4 - 2, spi=0x100 + number, seq=1, icv=b"\x00" * (size - 12),
              padding=b"")


def finish(frame, pad=True, cut=None):
    data = bytes(frame)
    if cut is not None:
        data = data[:cut]
    if pad and len(data) < MIN_FRAME:
        data += b"\x00" * (MIN_FRAME - len(data))
    return data


def ipv4(upper, tags="", payload=8, pad=True, cut=None, proto=None, **fields):
    number = next_serial()
    ip = ipv4_layer(number, PROTO[upper] if proto is None else proto, **fields)
    frame = ethernet(tags, ETHERTYPE_IPV4) / ip
    layer = upper_layer(upper, number, payload)
    if upper == "icmpv6":
        layer.cksum = 0  # no IPv6 pseudo-header to sum
    if layer is not None:
        frame = frame / layer
    return finish(frame, pad, cut)


# exts: (kind, size) or (kind, size, fragment offset)
def ipv6(upper, tags="", exts=(), payload=8, pad=True, cut=None, proto=None, **fields):
    number = next_serial()
    upper_code = PROTO[upper] if proto is None else proto
    codes = [EXT_CODE[ext[0]] for ext in exts] + [upper_code]
    frame = ethernet(tags, ETHERTYPE_IPV6) / ipv6_layer(number, codes[0], **fields)
    for position, ext in enumerate(exts):
        frame = frame / ext_layer(ext[0], codes[position + 1], ext[1], ext[2] if len(ext) > 2 else 0, number)
    layer = upper_layer(upper, number, payload)
    if layer is not None:
        frame = frame / layer
    return finish(frame, pad, cut)


def other(ether_type, tags="", payload=46):
    next_serial()
    frame = ethernet(tags, ether_type) / Raw(bytes(range(payload)))
    return finish(frame)


def patch(data, at, value):
    return data[:at] + bytes([value]) + data[at + 1:]


# VALID
def valid_cases():
    capture = Capture("valid")
    for family, kinds in (("ipv4", ("tcp", "udp", "icmp", "exp")), ("ipv6", ("tcp", "udp", "icmpv6", "nonext"))):
        for kind in kinds:
            for tag_name, tags in TAG_SETS.items():
                build = ipv4 if family == "ipv4" else ipv6
                capture.add(f"{family}_{kind}_{tag_name}", NONE, build(kind, tags))

    # Other protocols and every extension header type
    capture.add("ipv4_sctp_ports_not_kept", NONE, ipv4("sctp", payload=16))
    capture.add("ipv4_proto58_no_icmp_fields", NONE, ipv4("icmpv6", proto=58))
    capture.add("ipv6_proto1_no_icmp_fields", NONE, ipv6("icmp"))
    capture.add("ipv6_icmpv6_type_code", NONE, ipv6("icmpv6", "s"))
    for kind, size in (("hbh", 8), ("hbh", 24), ("rt", 8), ("rt", 24), ("frag", 8), ("ah", 12), ("ah", 24),
                       ("dst", 16)):
        capture.add(f"ipv6_{kind}{size}_tcp", NONE, ipv6("tcp", exts=((kind, size),)))
    capture.add("ipv6_hbh_dst_udp", NONE, ipv6("udp", "c", exts=(("hbh", 8), ("dst", 8))))
    capture.add("ipv6_ah_frag_icmpv6", NONE, ipv6("icmpv6", "sc", exts=(("ah", 16), ("frag", 8))))
    capture.add("ipv4_more_fragments_offset0", NONE, ipv4("udp", flags="MF"))
    capture.add("ipv4_dont_fragment", NONE, ipv4("tcp", "s", flags="DF"))
    capture.add("ipv4_ihl6_udp", NONE, ipv4("udp", options=[IPOption_NOP()] * 3 + [IPOption_EOL()]))

    # Longer than the window
    capture.add("ipv4_tcp_len1000", NONE, ipv4("tcp", payload=946))
    capture.add("ipv6_udp_len1518", NONE, ipv6("udp", "cc", payload=1448))
    capture.add("ipv4_udp_len9000", NONE, ipv4("udp", "c", payload=8950))
    capture.add("ipv6_trailer_after_datagram", NONE, ipv6("tcp", payload=0) + bytes(range(40)))
    return capture


# EXCEPTIONS
def exception_cases():
    capture = Capture("exceptions")

    # Truncated
    capture.add("trunc_eth_len0", TRUNCATED, b"")
    capture.add("trunc_eth_len10", TRUNCATED, ipv4("tcp", pad=False, cut=10))
    capture.add("trunc_eth_len13", TRUNCATED, ipv6("tcp", pad=False, cut=13))
    capture.add("trunc_eth_tag_len17", TRUNCATED, ipv4("tcp", "c", pad=False, cut=17))
    capture.add("trunc_eth_two_tags_len21", TRUNCATED, ipv4("tcp", "sc", pad=False, cut=21))
    capture.add("trunc_ipv4_len14", TRUNCATED, ipv4("tcp", pad=False, cut=14))
    capture.add("trunc_ipv6_len18_tag", TRUNCATED, ipv6("tcp", "s", pad=False, cut=18))
    capture.add("trunc_ipv4_len17", TRUNCATED, ipv4("tcp", pad=False, cut=17))
    capture.add("trunc_ipv6_len19", TRUNCATED, ipv6("tcp", pad=False, cut=19))
    capture.add("badihl_4_len15", BAD_IHL, ipv4("tcp", ihl=4, pad=False, cut=15))
    capture.add("trunc_walk_plen0_hbh", TRUNCATED, ipv6("tcp", exts=(("hbh", 8),), plen=0))
    capture.add("trunc_walk_plen8_second_ext", TRUNCATED, ipv6("tcp", exts=(("hbh", 8), ("dst", 8)), plen=8))
    capture.add("trunc_walk_plen2_frag_offset", TRUNCATED, ipv6("tcp", exts=(("frag", 8),), plen=2))
    capture.add("trunc_upper_ipv4_len20_tcp", TRUNCATED, ipv4("tcp", len=20))
    capture.add("trunc_upper_ipv4_len21_icmp", TRUNCATED, ipv4("icmp", len=21))
    capture.add("trunc_upper_ipv6_plen9_udp", TRUNCATED, ipv6("udp", "c", exts=(("dst", 8),), plen=9))

    # Bad version
    capture.add("badver_ipv4_version6", BAD_VERSION, ipv4("tcp", version=6))
    capture.add("badver_ipv4_version0", BAD_VERSION, ipv4("udp", "c", version=0))
    capture.add("badver_ipv6_version4", BAD_VERSION, ipv6("tcp", version=4))
    capture.add("badver_ipv6_version15", BAD_VERSION, ipv6("udp", "s", version=15))

    # Bad IHL
    capture.add("badihl_0", BAD_IHL, ipv4("tcp", ihl=0))
    capture.add("badihl_4_tagged", BAD_IHL, ipv4("udp", "sc", ihl=4))

    # Length mismatch
    capture.add("lenmis_ipv4_65535", LENGTH_MISMATCH, ipv4("tcp", len=65535))
    capture.add("lenmis_ipv4_below_ihl", LENGTH_MISMATCH,
                ipv4("udp", len=22, options=[IPOption_NOP()] * 3 + [IPOption_EOL()]))
    capture.add("lenmis_ipv4_len19", LENGTH_MISMATCH, ipv4("tcp", len=19))
    capture.add("lenmis_ipv6_plen_past_frame", LENGTH_MISMATCH, ipv6("udp", "c", plen=200))

    # Chain past window
    capture.add("cpw_four_ext_in_window", CHAIN_PAST_WINDOW,
                ipv6("tcp", exts=(("hbh", 8), ("dst", 8), ("rt", 8), ("dst", 8))))
    capture.add("cpw_four_ext_frag_last", CHAIN_PAST_WINDOW,
                ipv6("udp", "c", exts=(("hbh", 8), ("dst", 8), ("rt", 8), ("frag", 8, 5))))
    capture.add("cpw_walk_ext_at_134", CHAIN_PAST_WINDOW, ipv6("tcp", exts=(("hbh", 80), ("dst", 8))))
    capture.add("cpw_upper_udp_at_126", CHAIN_PAST_WINDOW, ipv6("udp", exts=(("hbh", 72),)))
    capture.add("cpw_upper_tcp_at_158", CHAIN_PAST_WINDOW, ipv6("tcp", "cc", exts=(("hbh", 96),), payload=40))

    # Non-first fragment
    capture.add("nff_ipv4_offset1", NON_FIRST_FRAGMENT, ipv4("tcp", frag=1))
    capture.add("nff_ipv4_offset8191_mf", NON_FIRST_FRAGMENT, ipv4("udp", "s", frag=8191, flags="MF"))
    capture.add("nff_ipv4_icmp_offset100", NON_FIRST_FRAGMENT, ipv4("icmp", frag=100))
    capture.add("nff_ipv6_first_ext", NON_FIRST_FRAGMENT, ipv6("tcp", exts=(("frag", 8, 100),)))
    capture.add("nff_ipv6_third_ext", NON_FIRST_FRAGMENT,
                ipv6("udp", "c", exts=(("hbh", 8), ("dst", 8), ("frag", 8, 1))))
    capture.add("nff_ipv6_next_is_ext", NON_FIRST_FRAGMENT, ipv6("tcp", exts=(("frag", 8, 7), ("dst", 8))))

    # Not IP
    capture.add("notip_arp", NOT_IP, other(0x0806))
    capture.add("notip_lldp_tagged", NOT_IP, other(0x88CC, "c"))
    capture.add("notip_length_field", NOT_IP, other(0x0040))
    capture.add("notip_mpls_ipv4", NOT_IP, b"".join([bytes(Ether(dst=DST_MAC, src=SRC_MAC, type=0x8847)),
                                                      bytes.fromhex("000641ff"), ipv4("tcp", pad=False)[14:]]))
    capture.add("notip_third_tag_ipv4", NOT_IP, ipv4("tcp", "scc"))
    capture.add("notip_third_tag_ipv6", NOT_IP, ipv6("udp", "ccs"))
    return capture


# BOUNDARIES
# The header offsets behind Ethernet are 2 modulo 4, so a chain cannot end at byte 120 or 128. The
# boundary cases put the last needed byte of the chain at byte 119 or 127 instead.
def boundary_cases():
    capture = Capture("boundaries")

    # IHL
    capture.add("ihl5_tcp", NONE, ipv4("tcp", ihl=5))
    capture.add("ihl15_tcp", NONE, ipv4("tcp", "sc", options=[IPOption_NOP()] * 39 + [IPOption_EOL()]))
    capture.add("ihl4", BAD_IHL, ipv4("tcp", ihl=4))
    capture.add("ihl15_len60_tcp", TRUNCATED, ipv4("tcp", len=60, options=[IPOption_NOP()] * 39 + [IPOption_EOL()]))

    # IP length against the frame
    capture.add("ipv4_len_equal_frame", NONE, ipv4("udp", payload=30, pad=False))
    capture.add("ipv4_len_frame_plus1", LENGTH_MISMATCH, ipv4("udp", payload=30, pad=False, len=59))
    capture.add("ipv6_plen_equal_frame", NONE, ipv6("tcp", "c", pad=False))
    capture.add("ipv6_plen_frame_plus1", LENGTH_MISMATCH, ipv6("tcp", "c", pad=False, plen=29))

    # VLAN tags
    capture.add("tags1_ipv4", NONE, ipv4("udp", "s"))
    capture.add("tags2_ipv4", NONE, ipv4("udp", "ss"))
    capture.add("tags3_ipv4", NOT_IP, ipv4("udp", "sss"))
    capture.add("tags2_cut_at_l3", TRUNCATED, ipv6("tcp", "cs", pad=False, cut=21))

    # Extension header count
    capture.add("ext3_tcp", NONE, ipv6("tcp", exts=(("hbh", 8), ("dst", 8), ("rt", 8))))
    capture.add("ext4_tcp", CHAIN_PAST_WINDOW, ipv6("tcp", exts=(("hbh", 8), ("dst", 8), ("rt", 8), ("dst", 8))))
    capture.add("ext3_frag_third_first", NONE, ipv6("udp", "c", exts=(("hbh", 8), ("ah", 12), ("frag", 8))))

    # Fragments
    capture.add("ipv4_first_fragment", NONE, ipv4("tcp", flags="MF", frag=0))
    capture.add("ipv4_second_fragment", NON_FIRST_FRAGMENT, ipv4("tcp", flags="MF", frag=1))
    capture.add("ipv6_first_fragment", NONE, ipv6("udp", exts=(("frag", 8, 0),)))
    capture.add("ipv6_second_fragment", NON_FIRST_FRAGMENT, ipv6("udp", exts=(("frag", 8, 1),)))

    # Short datagrams
    capture.add("ipv4_len22_udp_frame64", TRUNCATED, finish(ipv4("udp", len=22, pad=False, payload=0) + bytes(22)))
    capture.add("ipv4_len24_udp_frame64", NONE, finish(ipv4("udp", len=24, pad=False, payload=0) + bytes(22)))
    capture.add("ipv6_plen0_tcp", TRUNCATED, ipv6("tcp", plen=0))
    capture.add("ipv6_plen4_tcp", NONE, ipv6("tcp", plen=4))
    capture.add("ipv6_plen3_tcp", TRUNCATED, ipv6("tcp", plen=3))

    # Window edge: the upper layer starts at the chain end
    capture.add("chain_end118_icmpv6_bytes_end120", NONE, ipv6("icmpv6", exts=(("hbh", 64),)))
    capture.add("chain_end118_udp_bytes_end122", NONE, ipv6("udp", exts=(("hbh", 64),)))
    capture.add("chain_end122_tcp_bytes_end126", NONE, ipv6("tcp", "c", exts=(("hbh", 64),)))
    capture.add("chain_end126_icmpv6_bytes_end128", NONE, ipv6("icmpv6", exts=(("hbh", 72),)))
    capture.add("chain_end126_ah_icmpv6_bytes_end128", NONE, ipv6("icmpv6", exts=(("ah", 72),)))
    capture.add("chain_end126_two_tags_icmpv6", NONE, ipv6("icmpv6", "sc", exts=(("dst", 64),)))
    capture.add("chain_end126_udp_bytes_end130", CHAIN_PAST_WINDOW, ipv6("udp", exts=(("hbh", 72),)))
    capture.add("chain_end126_other_protocol", NONE, ipv6("nonext", exts=(("hbh", 72),), payload=16))
    capture.add("chain_end130_icmpv6", CHAIN_PAST_WINDOW, ipv6("icmpv6", "c", exts=(("hbh", 72),)))

    # Window edge: an extension header starts at the chain end
    capture.add("ext_at126_dst_then_tcp_at134", CHAIN_PAST_WINDOW, ipv6("tcp", exts=(("hbh", 72), ("dst", 8))))
    capture.add("ext_at126_frag", CHAIN_PAST_WINDOW, ipv6("tcp", exts=(("hbh", 72), ("frag", 8))))
    capture.add("ext_at126_frag_offset_nonzero", CHAIN_PAST_WINDOW, ipv6("tcp", exts=(("hbh", 72), ("frag", 8, 3))))
    capture.add("ext_at122_frag_offset_nonzero", NON_FIRST_FRAGMENT, ipv6("tcp", "c", exts=(("hbh", 64), ("frag", 8, 3))))
    capture.add("ext_at130", CHAIN_PAST_WINDOW, ipv6("tcp", "c", exts=(("hbh", 72), ("dst", 8))))
    return capture


# WRITING
def write_capture(capture, folder):
    with PcapWriter(str(folder / f"{capture.name}.pcap"), linktype=1, endianness="<", sync=True) as writer:
        writer.write_header(None)
        for case in capture.cases:
            writer.write_packet(case.frame, sec=TIME_BASE + case.serial, usec=0)


def main():
    parser = argparse.ArgumentParser(description="Write the pcap test captures and their case index.")
    parser.add_argument("--out", type=pathlib.Path, default=pathlib.Path(__file__).resolve().parent)
    folder = parser.parse_args().out
    folder.mkdir(parents=True, exist_ok=True)
    captures = [valid_cases(), exception_cases(), boundary_cases()]
    lines = []
    for capture in captures:
        write_capture(capture, folder)
        for case in capture.cases:
            lines.append(f"{capture.name}.pcap {case.serial} {case.exc_class} {case.name}\n")
    (folder / "cases.txt").write_text("".join(lines))
    print(f"{len(lines)} packets in {len(captures)} captures written to {folder}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
