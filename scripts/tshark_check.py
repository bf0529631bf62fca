#!/usr/bin/env python3
import argparse
import collections
import os
import pathlib
import re
import shutil
import subprocess
import sys
import xml.etree.ElementTree as ElementTree

WINDOW = 128
MAX_TAGS = 2
MAX_EXT_HEADERS = 3
ETHERTYPE_IPV4 = 0x0800
ETHERTYPE_IPV6 = 0x86DD
TAG_FIELDS = ("vlan.id", "ieee8021ad.id", "ieee8021ad.svid", "ieee8021ad.cvid")
TAG_PROTOS = ("vlan", "ieee8021ad")
TYPE_FIELDS = ("eth.type", "eth.len", "vlan.etype", "vlan.len", "ieee8021ah.etype")
ERROR_EXPERTS = ("ip.bogus_ip_version", "ipv6.bogus_ipv6_version", "ip.bogus_header_length", "ip.bogus_ip_length",
                 "ipv6.plen_exceeds_framing")
EXT_HEADERS = {0: "ipv6.hopopts", 43: "ipv6.routing", 44: "ipv6.fraghdr", 51: "ah", 60: "ipv6.dstopts"}
UPPER_HEADER_BYTES = {"tcp": 20, "udp": 8, "icmp": 8, "icmpv6": 4}

# Both defragment options are off, so that tshark decodes the upper layer of a first fragment.
TSHARK_OPTIONS = ["-o", "ip.defragment:FALSE", "-o", "ipv6.defragment:FALSE", "-T", "pdml"]

# CLASSES
NONE, TRUNCATED, BAD_VERSION, BAD_IHL, LENGTH_MISMATCH, CHAIN_PAST_WINDOW, NON_FIRST_FRAGMENT, NOT_IP = range(8)
FAMILY_IPV4 = 1
FAMILY_IPV6 = 2

# RULES
# Each names a way in which the specification departs from tshark's decode on purpose.
RULES = {
    "two-tag-limit": "tshark decodes a third VLAN tag, the block takes two and finds the frame not IP",
    "ethertype-only": "tshark finds IP behind another EtherType, the block reads IP only behind 0x0800 and 0x86DD",
    "window": "a byte the block needs lies at or past byte 128, and tshark has no window",
    "ext-limit": "a fourth IPv6 extension header is chain past window, and tshark decodes it",
    "datagram-end": "the needed bytes lie past the IP datagram end, which tshark leaves undecoded without a complaint",
    "ports-only": "tshark flags an upper-layer header cut by the datagram end, the block needs only its first bytes",
    "icmp-family": "tshark decodes ICMP in IPv6 or ICMPv6 in IPv4, the key keeps L4 fields only for the family's own",
    "zeroed": "the key zeroes fields after this exception that tshark decodes",
}

KEY_FIELDS = ("tags", "class", "family", "protocol", "src_l4", "dst_l4", "src", "dst")
DUMP_LINE = re.compile(r"packet (\d+) len (\d+) tags (\d+) class (\d) family (\d) protocol (\d+) src_l4 (\d+) "
                       r"dst_l4 (\d+) src ([0-9a-f]{32}) dst ([0-9a-f]{32})")
DUMP_END = re.compile(r"packets (\d+)")


class CheckError(Exception):
    pass


# TSHARK DECODE
class Decode:
    def __init__(self, packet):
        self.fields = collections.defaultdict(list)
        self.protos = collections.defaultdict(list)
        for element in packet.iter():
            name = element.get("name")
            if element.tag == "field" and name:
                self.fields[name].append(element)
            elif element.tag == "proto" and name:
                self.protos[name].append(element)
        self.frame_len = self.number("frame.len")
        self.malformed = "_ws.malformed" in self.protos
        self.errors = sorted(name for name in ERROR_EXPERTS if name in self.fields)

    def find(self, name, pos=None):
        for element in self.fields.get(name, []):
            if pos is None or element.get("pos") == str(pos):
                return element
        return None

    def number(self, name, pos=None):
        element = self.find(name, pos)
        if element is None:
            where = "" if pos is None else f" at byte {pos}"
            raise CheckError(f"tshark gives no {name}{where}")
        return int(element.get("show"), 0)

    def address(self, name, pos):
        element = self.find(name, pos)
        if element is None or not element.get("value"):
            raise CheckError(f"tshark gives no {name} at byte {pos}")
        return int(element.get("value"), 16)

    def proto_at(self, name, pos):
        for element in self.protos.get(name, []):
            if element.get("pos") == str(pos):
                return element
        return None

    # A tag counts when tshark decodes a tag header or a tag ID at its offset. The 802.1ad decoder
    # folds a second tag into the first, so counting its layers falls short.
    def tag_count(self):
        starts = {int(element.get("pos")) for name in TAG_FIELDS for element in self.fields.get(name, [])}
        starts |= {int(element.get("pos")) for name in TAG_PROTOS for element in self.protos.get(name, [])}
        tags = 0
        while 14 + 4 * tags in starts:
            tags += 1
        return tags

    def type_at(self, pos):
        for name in TYPE_FIELDS:
            element = self.find(name, pos)
            if element is not None:
                return int(element.get("show"), 0) if name.endswith("type") else int(element.get("value"), 16)
        raise CheckError(f"tshark gives no EtherType at byte {pos}")

    def has_ip(self):
        return "ip" in self.protos or "ipv6" in self.protos

    def upper_protos(self):
        return [name for name in UPPER_HEADER_BYTES if name in self.protos]


def needed_state(first, count, datagram_end, frame_len):
    if any(index >= datagram_end or index >= frame_len for index in range(first, first + count)):
        return TRUNCATED
    if any(index >= WINDOW for index in range(first, first + count)):
        return CHAIN_PAST_WINDOW
    return NONE


# SPECIFICATION WALK OVER THE DECODE
# Follows the checks of the specification in their order, reading every value from tshark's decode
# at the offset the specification gives. Every place where the result departs from tshark's own
# verdict adds the rule that allows it.
class Walk:
    def __init__(self, decode):
        self.decode = decode
        self.rules = []
        self.key = dict.fromkeys(KEY_FIELDS, 0)

    def rule(self, name):
        if name not in self.rules:
            self.rules.append(name)

    def finish(self, exc_class, stage):
        self.key["class"] = exc_class
        decode = self.decode
        if exc_class == TRUNCATED and not decode.malformed:
            if stage not in ("walk", "upper"):
                raise CheckError("the block finds the frame truncated, tshark decodes it without a complaint")
            self.rule("datagram-end")
        if exc_class == BAD_VERSION and not {"ip.bogus_ip_version", "ipv6.bogus_ipv6_version"} & set(decode.errors):
            raise CheckError("bad version without tshark's bogus version")
        if exc_class == BAD_IHL and "ip.bogus_header_length" not in decode.errors:
            raise CheckError("bad IHL without tshark's bogus header length")
        if exc_class == LENGTH_MISMATCH and not {"ip.bogus_ip_length", "ipv6.plen_exceeds_framing"} & set(decode.errors):
            raise CheckError("length mismatch without tshark's length complaint")
        if exc_class == NONE and (decode.malformed or decode.errors):
            if "ports-only" not in self.rules:
                raise CheckError(f"tshark reports {', '.join(decode.errors) or 'a malformed packet'} on a header "
                                 "the specification finds well formed")

        # Fields that the key zeroes and that tshark decodes
        if exc_class != NONE:
            if stage == "ip" and (decode.find("ip.src") is not None or decode.find("ipv6.src") is not None):
                self.rule("zeroed")
            if stage != "ethernet" and decode.upper_protos():
                self.rule("zeroed")
        return self.key

    def run(self):
        decode = self.decode
        key = self.key
        frame_len = decode.frame_len

        # ETHERNET
        tags = decode.tag_count()
        key["tags"] = min(tags, MAX_TAGS)
        l3 = 14 + 4 * key["tags"]
        if frame_len < l3:
            return self.finish(TRUNCATED, "ethernet")
        if tags > MAX_TAGS:
            self.rule("two-tag-limit")
            return self.finish(NOT_IP, "ethernet")
        ether_type = decode.type_at(l3 - 2)
        if ether_type not in (ETHERTYPE_IPV4, ETHERTYPE_IPV6):
            if decode.has_ip():
                self.rule("ethertype-only")
            return self.finish(NOT_IP, "ethernet")
        ipv4 = ether_type == ETHERTYPE_IPV4
        key["family"] = FAMILY_IPV4 if ipv4 else FAMILY_IPV6

        # IP HEADER
        if frame_len < l3 + 1:
            return self.finish(TRUNCATED, "ip")
        if decode.number("ip.version" if ipv4 else "ipv6.version", l3) != (4 if ipv4 else 6):
            return self.finish(BAD_VERSION, "ip")
        if ipv4:
            header_len = decode.number("ip.hdr_len", l3)
            if header_len < 20:
                return self.finish(BAD_IHL, "ip")
            if frame_len < l3 + 4:
                return self.finish(TRUNCATED, "ip")
            total_len = decode.number("ip.len", l3 + 2)
            datagram_end = l3 + total_len
            if datagram_end > frame_len or total_len < header_len:
                return self.finish(LENGTH_MISMATCH, "ip")
            key["src"] = decode.address("ip.src", l3 + 12) << 96
            key["dst"] = decode.address("ip.dst", l3 + 16) << 96
            next_header = decode.number("ip.proto", l3 + 9)
            if decode.number("ip.frag_offset", l3 + 6) != 0:
                key["protocol"] = next_header
                return self.finish(NON_FIRST_FRAGMENT, "fragment")
            cursor = l3 + header_len
        else:
            if frame_len < l3 + 6:
                return self.finish(TRUNCATED, "ip")
            datagram_end = l3 + 40 + decode.number("ipv6.plen", l3 + 4)
            if datagram_end > frame_len:
                return self.finish(LENGTH_MISMATCH, "ip")
            key["src"] = decode.address("ipv6.src", l3 + 8)
            key["dst"] = decode.address("ipv6.dst", l3 + 24)
            next_header = decode.number("ipv6.nxt", l3 + 6)
            cursor = l3 + 40

            # EXTENSION WALK
            seen = 0
            while next_header in EXT_HEADERS:
                if seen == MAX_EXT_HEADERS:
                    self.rule("ext-limit")
                    return self.finish(CHAIN_PAST_WINDOW, "walk")
                name = EXT_HEADERS[next_header]
                state = needed_state(cursor, 4 if name == "ipv6.fraghdr" else 2, datagram_end, frame_len)
                if state == CHAIN_PAST_WINDOW:
                    self.rule("window")
                if state != NONE:
                    return self.finish(state, "walk")
                proto = decode.proto_at(name, cursor)
                if proto is None:
                    raise CheckError(f"tshark does not decode the {name} header at byte {cursor}")
                if name == "ipv6.fraghdr":
                    following = decode.number("ipv6.fraghdr.nxt", cursor)
                    if decode.number("ipv6.fraghdr.offset", cursor + 2) != 0:
                        key["protocol"] = following
                        return self.finish(NON_FIRST_FRAGMENT, "fragment")
                    size = 8
                elif name == "ah":
                    following = decode.number("ah.next_header", cursor)
                    size = (decode.number("ah.length", cursor + 1) + 2) * 4
                else:
                    following = decode.number(f"{name}.nxt", cursor)
                    size = (decode.number(f"{name}.len", cursor + 1) + 1) * 8
                if cursor + size <= min(datagram_end, frame_len) and int(proto.get("size")) != size:
                    raise CheckError(f"tshark sizes the {name} header at byte {cursor} as {proto.get('size')} bytes, "
                                     f"the specification as {size}")
                cursor += size
                next_header = following
                seen += 1

        # UPPER LAYER
        key["protocol"] = next_header
        if next_header == 6:
            upper, needed = "tcp", 4
        elif next_header == 17:
            upper, needed = "udp", 4
        elif next_header == (1 if ipv4 else 58):
            upper, needed = ("icmp" if ipv4 else "icmpv6"), 2
        else:
            upper, needed = None, 0
            if decode.proto_at("icmp", cursor) is not None or decode.proto_at("icmpv6", cursor) is not None:
                self.rule("icmp-family")
        state = needed_state(cursor, needed, datagram_end, frame_len)
        if state == CHAIN_PAST_WINDOW:
            self.rule("window")
        if state != NONE:
            return self.finish(state, "upper")
        if upper in ("tcp", "udp"):
            key["src_l4"] = decode.number(f"{upper}.srcport", cursor)
            key["dst_l4"] = decode.number(f"{upper}.dstport", cursor + 2)
        elif upper:
            key["src_l4"] = decode.number(f"{upper}.type", cursor)
            key["dst_l4"] = decode.number(f"{upper}.code", cursor + 1)
        if upper:
            proto = decode.proto_at(upper, cursor)
            if decode.malformed and proto is not None and int(proto.get("size")) < UPPER_HEADER_BYTES[upper] \
                    and cursor + int(proto.get("size")) >= datagram_end:
                self.rule("ports-only")
        return self.finish(NONE, "upper")


# INPUTS
def run_tshark(capture):
    result = subprocess.run(["tshark", "-r", str(capture)] + TSHARK_OPTIONS, capture_output=True, text=True)
    if result.returncode != 0:
        raise CheckError(f"tshark failed on {capture}: {result.stderr.strip()}")
    return [Decode(packet) for packet in ElementTree.fromstring(result.stdout).findall("packet")]


def run_dump(dump, capture, out):
    result = subprocess.run([str(dump), f"+PCAP={capture}", f"+OUT={out}"], capture_output=True, text=True)
    if result.returncode != 0:
        raise CheckError(f"the dump harness failed on {capture}: {result.stdout.strip()} {result.stderr.strip()}")
    packets = []
    count = None
    for number, line in enumerate(out.read_text().splitlines(), 1):
        match = DUMP_LINE.fullmatch(line)
        end = DUMP_END.fullmatch(line)
        if match and count is None:
            values = [int(text) for text in match.groups()[:8]] + [int(text, 16) for text in match.groups()[8:]]
            packet = dict(zip(("number", "len") + KEY_FIELDS[:6] + ("src", "dst"), values))
            if packet["number"] != len(packets) + 1:
                raise CheckError(f"{out} line {number}: packet {packet['number']} out of order")
            packets.append(packet)
        elif end and count is None:
            count = int(end.group(1))
        else:
            raise CheckError(f"{out} line {number}: cannot parse '{line}'")
    if count != len(packets):
        raise CheckError(f"{out}: {len(packets)} packet lines, the harness counted {count}")
    return packets


def read_index(folder):
    cases = collections.OrderedDict()
    for number, line in enumerate((folder / "cases.txt").read_text().splitlines(), 1):
        parts = line.split()
        if len(parts) != 4 or not parts[1].isdigit() or not parts[2].isdigit():
            raise CheckError(f"cases.txt line {number}: cannot parse '{line}'")
        cases.setdefault(parts[0], []).append((int(parts[1]), int(parts[2]), parts[3]))
    if not cases:
        raise CheckError("cases.txt lists no case")
    return cases


# COMPARISON
def check_packet(model, decode, intended):
    walk = Walk(decode)
    expected = walk.run()
    differences = [f"{field} model {model[field]:#x} tshark {expected[field]:#x}" for field in KEY_FIELDS
                   if model[field] != expected[field]]
    if model["len"] != decode.frame_len:
        differences.append(f"length model {model['len']} tshark {decode.frame_len}")
    if model["class"] != intended:
        differences.append(f"class {model['class']} differs from the case's class {intended}")
    if differences:
        raise CheckError("; ".join(differences))
    return walk.rules


def main():
    parser = argparse.ArgumentParser(description="Compare the parsing model with tshark on the test captures.")
    parser.add_argument("--cases", type=pathlib.Path, required=True, help="folder with cases.txt and the captures")
    parser.add_argument("--dump", type=pathlib.Path, required=True, help="the built dump harness")
    parser.add_argument("--work", type=pathlib.Path, required=True, help="folder for the harness output")
    args = parser.parse_args()

    if shutil.which("tshark") is None:
        print("tshark_check: tshark is not installed (apt-get install tshark)")
        return 1
    if not os.access(args.dump, os.X_OK):
        print(f"tshark_check: no dump harness at {args.dump}")
        return 1
    args.work.mkdir(parents=True, exist_ok=True)

    outcomes = collections.Counter()
    rule_counts = collections.Counter()
    failures = 0
    try:
        index = read_index(args.cases)
    except (CheckError, OSError) as error:
        print(f"tshark_check: {error}")
        return 1

    for capture, cases in index.items():
        path = args.cases / capture
        try:
            decodes = run_tshark(path)
            models = run_dump(args.dump, path, args.work / f"{path.stem}.txt")
            if len(decodes) != len(cases) or len(models) != len(cases):
                raise CheckError(f"{len(cases)} cases, tshark decodes {len(decodes)} packets, "
                                 f"the harness {len(models)}")
        except (CheckError, OSError, ElementTree.ParseError) as error:
            print(f"{capture}: FAIL ({error})")
            failures += len(cases)
            outcomes["fail"] += len(cases)
            continue

        for (number, intended, name), model, decode in zip(cases, models, decodes):
            label = f"{capture} {number} {name}"
            try:
                if model["number"] != number:
                    raise CheckError(f"index packet {number} against harness packet {model['number']}")
                rules = check_packet(model, decode, intended)
            except CheckError as error:
                print(f"{label}: FAIL ({error})")
                failures += 1
                outcomes["fail"] += 1
                continue
            if rules:
                print(f"{label}: differ-by-rule ({', '.join(rules)})")
                outcomes["differ-by-rule"] += 1
                rule_counts.update(rules)
            else:
                print(f"{label}: agree")
                outcomes["agree"] += 1

    total = sum(outcomes.values())
    print(f"tshark_check: {total} packets in {len(index)} captures, {outcomes['agree']} agree, "
          f"{outcomes['differ-by-rule']} differ by rule, {outcomes['fail']} fail")
    for name, description in RULES.items():
        print(f"  rule {name}: {rule_counts[name]} packets ({description})")
    print(f"tshark_check: {total - failures} passed, {failures} failed")
    return 1 if failures or total == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
