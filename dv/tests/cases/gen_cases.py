#!/usr/bin/env python3

import argparse
import os
import random
import struct
import zlib

from scapy.all import IP, UDP, Dot1Q, Ether, IPOption, PcapWriter, Raw

HERE = os.path.dirname(os.path.abspath(__file__))
BLANK, EMIT, DROP, CONT = 2, 0, 1, 3
GROUPS = [0xEF010101, 0xEF010102, 0xEF010103, 0xEF010104]
PORT = 5000
SEQ_BASE = [1_000_000, 2_000_000, 3_000_000, 4_000_000]


# SYMBOLS

def default_map():
    entries = []
    for code in range(256):
        if 0x61 <= code <= 0x7A:
            entries.append((EMIT, code - 0x60))
        elif 0x41 <= code <= 0x5A:
            entries.append((EMIT, code - 0x40))
        elif 0x30 <= code <= 0x39:
            entries.append((EMIT, code - 0x30 + 27))
        elif code in (0x20, 0x09, 0x0A, 0x0D):
            entries.append((BLANK, 0))
        elif 0x80 <= code <= 0xBF:
            entries.append((CONT, 63))
        elif code < 0x20 or code == 0x7F:
            entries.append((DROP, 63))
        elif 0x21 <= code <= 0x2F:
            entries.append((EMIT, code - 0x21 + 37))
        elif 0x3A <= code <= 0x40:
            entries.append((EMIT, code - 0x3A + 52))
        elif 0x5B <= code <= 0x60:
            entries.append((EMIT, 59 + (code & 3)))
        else:
            entries.append((EMIT, 63))
    return entries


def fold(data, entries):
    symbols, last_blank = [], False
    for code in data:
        action, symbol = entries[code]
        if action == EMIT:
            symbols.append(symbol)
            last_blank = False
        elif action == BLANK:
            if not last_blank:
                symbols.append(symbol)
            last_blank = True
    return symbols


def automaton_limits(keywords):
    """States, most outputs of a state and stored transitions of a keyword set."""
    children, depth, fail, outputs = [{}], [0], [0], [set()]
    for kid, word in keywords.items():
        node = 0
        for s in word:
            if s not in children[node]:
                children[node][s] = len(children)
                children.append({})
                depth.append(depth[node] + 1)
                fail.append(0)
                outputs.append(set())
            node = children[node][s]
        outputs[node].add(kid)
    order, queue = [], list(children[0].values())
    while queue:
        node = queue.pop(0)
        order.append(node)
        for s, nxt in children[node].items():
            f = fail[node]
            while f and s not in children[f]:
                f = fail[f]
            fail[nxt] = children[f].get(s, 0) if children[f].get(s, 0) != nxt else 0
            queue.append(nxt)
    for node in order:
        outputs[node] |= outputs[fail[node]]

    def step(node, s):
        while node and s not in children[node]:
            node = fail[node]
        return children[node].get(s, 0)

    stored = 0
    for node in range(len(children)):
        if depth[node] >= 2:
            stored += sum(1 for s in range(64) if depth[step(node, s)] >= 3)
    return len(children), max(len(o) for o in outputs), stored


# FRAMES

def message(feed, category, seq, story_id, headline, before=0, after=0, version=1,
            offset=None, length=None):
    offset = 32 + before if offset is None else offset
    length = len(headline) if length is None else length
    header = struct.pack(">BBBBQQHHQ", version, feed, category, 0, seq, story_id, offset, length, 0)
    return header + bytes(before) + headline + bytes(after)


def frame(payload, group, port=PORT, vlan=False, options=False, proto=17, ip_checksum=None,
          flags=0, frag=0, udp_length=None, ip_length=None, ether_type=None, ihl=None, version=4):
    eth = Ether(dst="01:00:5e:01:01:01", src="02:00:00:00:00:01")
    if vlan:
        eth = eth / Dot1Q(vlan=5)
    ip = IP(src="10.0.0.1", dst="%d.%d.%d.%d" % tuple(group.to_bytes(4, "big")), proto=proto,
            flags=flags, frag=frag, ttl=64, version=version)
    if options:
        ip.options = [IPOption(b"\x01\x01\x01\x00")]
    if ihl is not None:
        ip.ihl = ihl
    if ip_length is not None:
        ip.len = ip_length
    udp = UDP(sport=4000, dport=port, chksum=0)
    if udp_length is not None:
        udp.len = udp_length
    data = bytearray(bytes(eth / ip / udp / Raw(payload)))
    l3 = 18 if vlan else 14
    if ether_type is not None:
        data[l3 - 2:l3] = ether_type.to_bytes(2, "big")
    if ip_checksum is not None:
        data[l3 + 10:l3 + 12] = ip_checksum.to_bytes(2, "big")
    return bytes(data)


def with_fcs(data, bad=False):
    fcs = zlib.crc32(data) & 0xFFFFFFFF
    if bad:
        fcs ^= 0x00010000
    return data + struct.pack("<I", fcs)


def line_cycles(length):
    """Line cycles a frame of this many bytes occupies at line rate (FCS, preamble and gap)."""
    return (length + 4 + 8 + 12 + 7) // 8


# CASE FILE

class Case:
    def __init__(self, name, seed, note):
        self.name, self.seed, self.note = name, seed, note
        self.rng = random.Random(seed)
        self.lines = [[], []]        # (segment, start, frame with FCS)
        self.keywords, self.rules, self.templates, self.maps = {}, {}, {}, {}
        self.filters, self.arm, self.extra = [], [0, 0, 0, 0], []
        self.caps, self.order_id = (255, 65535), 0x5000_0000_0000_0000
        self.next_free = [0, 0]
        self.seq = list(SEQ_BASE)
        self.story = seed << 40

    def add(self, line, data, start=None, segment=0, bad_fcs=False, gap=None):
        """Queues a frame; start is a segment-relative cycle, else back to back at line rate."""
        if start is None:
            start = self.next_free[line] + (gap or 0)
        raw = with_fcs(data, bad_fcs)
        self.lines[line].append((segment, start, raw))
        self.next_free[line] = start + line_cycles(len(data))
        return start

    def next_story(self, feed):
        seq = self.seq[feed]
        self.seq[feed] += 1
        self.story += 1
        return seq, self.story

    def write(self):
        for line in (0, 1):
            writer = PcapWriter(os.path.join(HERE, "%s.line%d.pcap" % (self.name, line)), linktype=1, sync=True)
            # record times from the start cycles, so a second run writes the same files
            writer.write_header(None)
            for segment, start, raw in self.lines[line]:
                usec = start * 256 // 100000
                writer.write_packet(raw, sec=segment * 1000 + usec // 1000000, usec=usec % 1000000)
            writer.close()
        with open(os.path.join(HERE, self.name + ".case"), "w") as out:
            out.write("# Generated by gen_cases.py (seed %d), do not edit. %s\n" % (self.seed, self.note))
            out.write("case %s\n" % self.name)
            for line in (0, 1):
                out.write("pcap %d %s.line%d.pcap\n" % (line, self.name, line))
            for kid in sorted(self.keywords):
                out.write("keyword %d %s\n" % (kid, ",".join(str(s) for s in self.keywords[kid])))
            for feed in sorted(self.maps):
                out.write("map %d %s\n" % (feed, "".join("%02x" % ((a << 6) | s) for a, s in self.maps[feed])))
            for rid in sorted(self.rules):
                r = self.rules[rid]
                refs = [(-1 if x is None else x) for x in r["required"] + r["excluded"]]
                out.write("rule %d %d %d %d %s %x %d\n" % (rid, 1, r["at_end"], r["rearm"],
                                                         " ".join(str(x) for x in refs), r["mask"], r["template"]))
            for tid in sorted(self.templates):
                t = self.templates[tid]
                out.write("template %d %d %d %d %d %s\n" % (tid, t["length"], t["order_id"], t["story_id"],
                                                            t["trigger"], t["data"][:t["length"]].hex()))
            for i, (lines, feed, port, group) in enumerate(self.filters):
                out.write("filter %d %d %d %d %x\n" % (i, lines, feed, port, group))
            out.write("caps %d %d\n" % self.caps)
            out.write("order_id %x\n" % self.order_id)
            out.write("arm %s\n" % " ".join("%x" % w for w in self.arm))
            for line in (0, 1):
                for index, (segment, start, _) in enumerate(self.lines[line]):
                    out.write("frame %d %d %d %d\n" % (line, segment, start, index))
            for text in self.extra:
                out.write(text + "\n")


# CONFIGURATION

def standard_filters(case):
    for feed in range(4):
        case.filters.append((3, feed, PORT, GROUPS[feed]))
    case.filters.append((1, 0, PORT + 1, GROUPS[0]))   # line 0 only, second port of feed 0


def add_keyword(case, kid, text, entries=None):
    case.keywords[kid] = fold(text.encode("utf-8") if isinstance(text, str) else text, entries or default_map())
    assert 1 <= len(case.keywords[kid]) <= 16, text


def add_rule(case, rid, required, excluded=(), at_end=False, rearm=True, mask=(1 << 64) - 1, length=None):
    req = list(required) + [None] * (4 - len(required))
    exc = list(excluded) + [None] * (2 - len(excluded))
    case.rules[rid] = dict(required=req, excluded=exc, at_end=int(at_end), rearm=int(rearm), mask=mask, template=rid)
    if not rearm:
        case.arm[rid // 64] |= 1 << (rid % 64)
    if length is None:
        pick = case.rng.random()
        length = case.rng.randint(25, 40) if pick < 0.6 else case.rng.randint(41, 80) if pick < 0.9 else case.rng.randint(81, 128)
    data = bytearray(case.rng.getrandbits(8) for _ in range(128))
    data[16] = rid
    # trigger time, story ID, rule and client order ID at fixed places so the harness can read them
    case.templates[rid] = dict(length=length, trigger=0, story_id=8, order_id=17, data=bytes(data))


SIXTEEN = ["2", "3", "4", "5", "6", "7", "8", "9", "23", "34", "45", "56", "67", "78", "89", "234"]
LETTERS = "abcdefghijklmnopqrstuvwxyz"


def keyword_set(case):
    """256 keywords with shared prefixes and suffixes, overlaps, a 16-symbol keyword and the
    sixteen-hit group. Returns the texts by ID."""
    rng = case.rng
    texts = {}
    texts[0] = "breakingnewsalrt"
    for i, w in enumerate(["he", "she", "his", "hers", "ushers"]):
        texts[1 + i] = w
    for i, w in enumerate(SIXTEEN):
        texts[6 + i] = w
    texts[22] = "caf\u00e9"
    texts[23] = "na\u00efve"
    texts[24] = "u.s."
    texts[25] = "q3 gdp"
    used = set(texts.values())
    kid = 26
    # stems with shared endings
    endings = ["", "s", "ed", "ing", "er", "ers", "al", "ally"]
    while kid < 26 + 16 * 8:
        stem = "".join(rng.choice(LETTERS) for _ in range(rng.randint(4, 5)))
        if any(stem in u or u in stem for u in used):
            continue
        for e in endings:
            texts[kid] = stem + e
            used.add(stem + e)
            kid += 1
    # bases and compounds ending in them
    while kid < 26 + 128 + 64:
        base = "".join(rng.choice(LETTERS) for _ in range(rng.randint(3, 6)))
        pre = "".join(rng.choice(LETTERS) for _ in range(rng.randint(2, 4)))
        if any(base in u or u in base or (pre + base) in u for u in used):
            continue
        texts[kid] = base
        texts[kid + 1] = pre + base
        used |= {base, pre + base}
        kid += 2
    while kid < 256:
        word = "".join(rng.choice(LETTERS) for _ in range(rng.randint(5, 8)))
        if any(word in u or u in word for u in used):
            continue
        texts[kid] = word
        used.add(word)
        kid += 1
    for k, text in texts.items():
        add_keyword(case, k, text)
    states, outs, stored = automaton_limits(case.keywords)
    assert states <= 1024 and outs <= 4 and stored <= 3500, (states, outs, stored)
    return texts


def random_rules(case):
    rng = case.rng
    for rid in range(256):
        required, excluded, at_end, rearm, mask = [rid], [], False, True, (1 << 64) - 1
        if rid % 8 == 3:
            required.append((rid + 1) % 256)
        if rid % 16 == 5:
            excluded.append(rng.randrange(256))
        if rid % 32 == 7:
            at_end = True
        if rid == 73:
            required, at_end, mask = [], True, 1 << 63
        if rid % 16 == 1:
            rearm = False
        if rid % 10 == 0:
            mask = rng.getrandbits(64) | 1
        add_rule(case, rid, required, excluded, at_end, rearm, mask)


def headline(case, texts, hits, length):
    """Random words with `hits` keywords placed among them, cut to at most `length` bytes."""
    rng = case.rng
    words = []
    for _ in range(hits):
        words.append(texts[rng.randrange(26, 256)] if rng.random() < 0.9 else texts[rng.randrange(0, 26)])
    while sum(len(w) + 1 for w in words) < length:
        words.append("".join(rng.choice(LETTERS + "   ,.") for _ in range(rng.randint(2, 9))))
    rng.shuffle(words)
    data = " ".join(words).encode("utf-8")
    return data[:length] if len(data) > length else data


def random_story(case, texts, line, feed, start=None, segment=0, gap=None, bad_fcs=False):
    rng = case.rng
    seq, story = case.next_story(feed)
    length = rng.choice([rng.randint(1, 40), rng.randint(20, 120), rng.randint(100, 256)])
    hits = rng.choice([0, 1, 1, 2, 2, 3])
    text = headline(case, texts, hits, length)
    category = 63 if rng.random() < 0.03 else rng.randrange(63)
    payload = message(feed, category, seq, story, text, before=rng.choice([0, 0, 0, 8, 40]),
                      after=rng.choice([0, 0, 16, 64, 200]))
    data = frame(payload, GROUPS[feed], vlan=rng.random() < 0.1, options=rng.random() < 0.1)
    return case.add(line, data, start=start, segment=segment, gap=gap, bad_fcs=bad_fcs), data


def flush_frames(case, segment=0):
    for line in (0, 1):
        case.add(line, frame(b"\x00" * 40, 0x0A000001), start=0 if segment == 0 else None, segment=segment)


# CASES

def case_directed():
    case = Case("uc1_directed", 11, "Directed keyword positions, overlaps and hits per beat.")
    standard_filters(case)
    texts = keyword_set(case)
    for rid in range(256):
        add_rule(case, rid, [rid], length=25 + rid % 16)
    custom = default_map()
    custom[ord("-")] = (BLANK, 0)
    custom[ord("_")] = (DROP, 63)
    custom[ord("~")] = (CONT, 63)
    case.maps[3] = custom
    add_keyword(case, 250, "x y")
    texts[250] = "x y"
    add_rule(case, 250, [250], length=32)
    flush_frames(case)
    rng = case.rng
    start = [200]

    def story(line, feed, data, before=0, after=0, vlan=False, options=False, at=None, category=5):
        seq, sid = case.next_story(feed)
        payload = message(feed, category, seq, sid, data, before=before, after=after)
        when = start[0] if at is None else at
        case.add(line, frame(payload, GROUPS[feed], vlan=vlan, options=options), start=when)
        if at is None:
            start[0] += 300

    filler = lambda n: bytes(rng.choice(b"bcdfgjkmpvwz") for _ in range(n))  # no keyword letters run
    long_kw = texts[0].encode()
    # 16-symbol keyword ending at positions 15, 16, 31, 32, 47, 48 and on byte 255 of 256
    for end in (15, 16, 31, 32, 47, 48, 63, 64, 127, 128):
        data = filler(end - 15) + long_kw + filler(rng.randint(0, 30))
        story(rng.randrange(2), rng.randrange(3), data)
    story(0, 0, filler(240) + long_kw)
    story(1, 1, filler(255 - 15 - 100) + long_kw + filler(100))
    # a 2-symbol pattern straddling each window and warm-up boundary, one story each
    pair = texts[1].encode()  # "he"
    for boundary in (16, 32, 48, 64, 80, 128, 240, 255):
        data = filler(boundary - 1) + pair + filler(rng.randint(0, 3))
        story(rng.randrange(2), 2, data[:256])
    # overlapping keywords, shared prefixes and suffixes in one headline
    story(0, 0, b"the ushers said his hers " + texts[26].encode() + b" " + texts[27].encode() + b" " +
          texts[26 + 128].encode() + b" " + texts[26 + 129].encode())
    # sixteen hits in one beat on both lines in one cycle (headline beat-aligned)
    for line, feed in ((0, 0), (1, 1)):
        seq, sid = case.next_story(feed)
        payload = message(feed, 5, seq, sid, b"23456789", before=6)
        case.add(line, frame(payload, GROUPS[feed]), start=start[0])
    start[0] += 300
    # continuation bytes across a beat boundary, map of feed 3, keyword on the last byte
    story(0, 0, b"cafe caf\xc3\xa9 au lait", before=5)
    story(1, 3, b"x--_-y and x~y")
    story(0, 1, b"a na\xc3\xafve u.s. q3 gdp")
    story(1, 2, b"2")
    story(0, 0, filler(20) + texts[40].encode(), vlan=True)
    story(1, 2, filler(7) + texts[41].encode() + b" " + texts[42].encode(), options=True)
    story(0, 1, filler(30) + texts[43].encode(), before=68, after=100)
    # many keywords in one story: first order then further orders back to back in rule order
    story(1, 0, b" ".join(texts[k].encode() for k in (60, 61, 100, 150, 151, 200, 201, 202)))
    # identical stories of two feeds on both lines in one cycle: lane B's first order is late
    for line, feed in ((0, 2), (1, 3)):
        seq, sid = case.next_story(feed)
        case.add(line, frame(message(feed, 5, seq, sid, b"news " + texts[70].encode()), GROUPS[feed]), start=start[0])
    start[0] += 300
    case.extra.append("drain 3000")
    return case


def random_traffic(case, texts, frames, feeds=((0, 1), (1, 2)), segment=0, shared=1):
    """Both lines at line rate; feed `shared` is carried on both lines as an A/B pair."""
    rng = case.rng
    pending = [[], []]
    for _ in range(frames):
        for line in (0, 1):
            feed = rng.choice(feeds[line])
            if feed == shared and line == 1 and pending[1]:
                data = pending[1].pop(0)
                case.add(line, data, segment=segment)
                continue
            _, data = random_story(case, texts, line, feed, segment=segment)
            if feed == shared and line == 0:
                pending[1].append(data)


def case_random(name, seed, frames, note, tready=None):
    case = Case(name, seed, note)
    standard_filters(case)
    texts = keyword_set(case)
    random_rules(case)
    flush_frames(case)
    random_traffic(case, texts, frames)
    if tready:
        case.extra.append(tready)
    case.extra.append("drain 3000")
    return case


def case_errors():
    case = Case("uc1_errors", 31, "Frame errors, FCS verdicts, duplicates, gaps and BAR0 errors.")
    standard_filters(case)
    texts = keyword_set(case)
    random_rules(case)
    flush_frames(case)
    rng = case.rng
    at = [100]

    def put(line, data, bad=False, step=160):
        case.add(line, data, start=at[0], bad_fcs=bad)
        at[0] += step

    def good(line, feed, text=None, after=0, bad=False, step=160, **kw):
        seq, sid = case.next_story(feed)
        text = text if text is not None else headline(case, texts, 2, 60)
        put(line, frame(message(feed, 3, seq, sid, text, after=after), GROUPS[feed], **kw), bad, step)
        return seq, sid

    kw_rule = 221              # a plain word, on-match, re-arming, every category
    kw = texts[kw_rule].encode()
    for feed in range(3):
        good(0, feed)
    # header checks, each once on each line
    for line in (0, 1):
        seq, sid = case.seq[0], 77
        body = message(0, 3, seq, sid, kw)
        put(line, frame(body, GROUPS[0], ether_type=0x86DD))                # check 1
        put(line, frame(body, GROUPS[0], vlan=True, ether_type=0x8100))     # double tag
        put(line, frame(body, GROUPS[0], version=6))                        # check 2
        put(line, frame(body, GROUPS[0], proto=6))                          # check 3
        put(line, frame(body, GROUPS[0], ip_checksum=0x1234))               # check 4
        put(line, frame(body, GROUPS[0], flags=1))                          # more fragments
        put(line, frame(body, GROUPS[0], frag=3))
        put(line, frame(body, GROUPS[0], port=PORT + 7))                    # check 5
        put(line, frame(body, GROUPS[3] + 16))
        put(line, frame(message(0, 3, seq, sid, kw), GROUPS[0], udp_length=39))   # check 6
        put(line, frame(message(0, 3, seq, sid, kw, version=2), GROUPS[0]))     # check 7
        put(line, frame(message(1, 3, seq, sid, kw), GROUPS[0]))
        put(line, frame(message(0, 3, seq, sid, kw, offset=31), GROUPS[0]))
        put(line, frame(message(0, 3, seq, sid, kw, length=0), GROUPS[0]))
        put(line, frame(message(0, 3, seq, sid, kw + bytes(300), length=257), GROUPS[0]))
        put(line, frame(message(0, 3, seq, sid, kw, length=len(kw) + 1), GROUPS[0]))
        whole = frame(body, GROUPS[0])
        for cut in (10, 16, 30, 40, 45, 60, 73):                             # runts
            put(line, whole[:cut])
    # the IPv4 total length is not checked, nor UDP length against it: both are messages
    seq, sid = case.next_story(0)
    put(0, frame(message(0, 3, seq, sid, kw), GROUPS[0], ip_length=20 + 39))
    seq, sid = case.next_story(0)
    put(1, frame(message(0, 3, seq, sid, kw), GROUPS[0], udp_length=200))
    case.filters.append((2, 3, PORT + 2, GROUPS[3]))                        # line 1 only
    put(0, frame(message(3, 3, 9, 9, kw), GROUPS[3], port=PORT + 2))        # line 0 not enabled
    # truncated headlines, one ending before the headline starts
    for cut in (74 + 3, 74 + 10, 74 - 1 + 1):
        seq, sid = case.next_story(1)
        data = frame(message(1, 3, seq, sid, kw + b" and more " + texts[31].encode()), GROUPS[1])
        put(1, data[:cut])
    # Ethernet padding after the datagram is ignored
    seq, sid = case.next_story(2)
    put(0, frame(message(2, 3, seq, sid, kw), GROUPS[2]) + bytes(30))
    # FCS: bad after the order completed (long body), bad before the fire, bad mid-order
    good(0, 0, kw, after=1400, bad=True, step=400)
    good(1, 0, kw, bad=True)
    # the frame's last beat is T + 82, so the verdict reaches the order unit at d + 5 while the
    # 16-beat order is on the stream
    seq, sid = case.next_story(0)
    case.templates[kw_rule]["length"] = 128
    plain = len(frame(message(0, 3, seq, sid, kw), GROUPS[0]))
    trigger = (plain - 1) // 8
    data = frame(message(0, 3, seq, sid, kw, after=8 * (trigger + 82) + 4 - plain), GROUPS[0])
    assert (len(data) - 1) // 8 == trigger + 82
    put(1, data, bad=True, step=400)
    # duplicates, a stale copy, gaps and a gap fill from the other line
    s1, _ = good(0, 1)
    stories = []
    for _ in range(3):
        stories.append(good(0, 1, step=120))
    put(1, frame(message(1, 3, s1, 5, kw), GROUPS[1]))                      # duplicate of s1
    case.seq[1] += 3                                                         # gap of three
    good(0, 1)
    fill = case.seq[1] - 2
    put(1, frame(message(1, 3, fill, 6, kw), GROUPS[1]))                    # gap fill on line 1
    put(0, frame(message(1, 3, fill, 6, kw), GROUPS[1]))                    # its duplicate
    case.seq[1] += 100
    good(0, 1)                                                               # a range gap
    put(1, frame(message(1, 3, s1, 5, kw), GROUPS[1]))                      # now stale
    for _ in range(40):
        good(rng.randrange(2), rng.randrange(3), bad=rng.random() < 0.2, step=rng.choice([20, 60, 120]))
    case.extra.append("bar0_errors")
    case.extra.append("drain 3000")
    return case


def case_line_reset():
    case = Case("uc1_line_reset", 41, "Line reset alone in mid-traffic, reload, traffic again.")
    standard_filters(case)
    texts = keyword_set(case)
    random_rules(case)
    flush_frames(case)
    random_traffic(case, texts, 150)
    reset_at = case.lines[0][100][1] + 7                                     # inside a frame of line 0
    case.extra.append("reset line 0 %d 40" % reset_at)
    for _ in range(150):
        for line in (0, 1):
            random_story(case, texts, line, line * 2, segment=1)
    case.extra.append("drain 3000")
    return case


def case_host_reset():
    case = Case("uc1_host_reset", 51, "Host reset alone in mid-traffic; the line path keeps firing.")
    standard_filters(case)
    texts = keyword_set(case)
    random_rules(case)
    flush_frames(case)
    random_traffic(case, texts, 300)
    case.extra.append("reset host 0 %d 60" % case.lines[1][120][1])
    case.extra.append("drain 3000")
    return case


def case_replay():
    case = Case("uc1_replay", 61, "First orders closer than one order length with long further orders.")
    standard_filters(case)
    rng = case.rng
    firsts = ["kf" + c for c in "abcdefgh"]
    furthers = ["zp" + c for c in "abcdefgh"]
    for i, w in enumerate(firsts):
        add_keyword(case, 1 + i, w)
        add_rule(case, 1 + i, [1 + i], length=rng.randint(25, 32))
    for i, w in enumerate(furthers):
        add_keyword(case, 200 + i, w)
        add_rule(case, 200 + i, [200 + i], length=128)
    flush_frames(case)
    for n in range(150):
        for line, feed in ((0, 0), (1, 2)):
            seq, sid = case.next_story(feed)
            words = [rng.choice(firsts)] + rng.sample(furthers, rng.choice([1, 2, 2, 3]))
            text = " ".join(words).encode()[:16].ljust(16, b" ")
            # line 1 runs 7 cycles behind, so first orders come about every 7 cycles
            case.add(line, frame(message(feed, 5, seq, sid, text), GROUPS[feed]), gap=7 if n == 0 and line else 0)
    case.extra.append("drain 3000")
    return case


def case_wrap():
    case = Case("uc1_wrap", 71, "16-byte headlines, story numbers wrap during a long ord_tready stall.")
    standard_filters(case)
    texts = keyword_set(case)
    random_rules(case)
    flush_frames(case)
    rng = case.rng
    for _ in range(420):
        for line, feed in ((0, 0), (1, 2)):
            seq, sid = case.next_story(feed)
            text = headline(case, texts, rng.choice([1, 1, 2]), 16).ljust(16, b" ")
            case.add(line, frame(message(feed, rng.randrange(63), seq, sid, text), GROUPS[feed]),
                     bad_fcs=rng.random() < 0.05)
    case.extra.append("tready stall 1500 5000")
    case.extra.append("drain 4000")
    return case


def case_trunc():
    case = Case("uc1_trunc", 81, "Truncated frames: TRUNC events, fires on the bytes received, no at-end fire.")
    standard_filters(case)
    texts = keyword_set(case)
    random_rules(case)
    add_rule(case, 250, [], at_end=True, mask=1 << 62)      # fires at the end of every category-62 headline
    flush_frames(case)
    at = [200]
    kw = texts[221].encode()
    text = b"xq " + kw + b" zz " + texts[222].encode() + b" and the rest of it"

    def story(line, feed, cut=None, category=62, before=0, bad=False, seq=None, step=300):
        if seq is None:
            seq, sid = case.next_story(feed)
        else:
            sid = 0x7700 + seq
        data = frame(message(feed, category, seq, sid, text, before=before), GROUPS[feed])
        head = 14 + 20 + 8 + 32 + before                      # first headline byte
        data = data if cut is None else data[:head + cut]
        case.add(line, data, start=at[0], bad_fcs=bad)
        at[0] += step
        return seq

    story(0, 0)                                               # whole headline, at-end fire
    for line in (0, 1):
        story(line, line, cut=3 + len(kw))                    # cut just after the keyword
        story(line, line, cut=3 + len(kw) - 1)                # cut on the keyword's last byte
        story(line, line, cut=2)                              # before the keyword
        story(line, line, cut=0)                              # ends with the header
        story(line, line, cut=0, before=12)                   # ends between header and headline
        story(line, line, cut=len(text) - 1)                  # one byte short
        story(line, line, cut=3 + len(kw) + 8, bad=True)      # bad FCS after its fire
    seq = story(0, 2)                                         # whole copy wins
    at[0] -= 300
    story(1, 2, cut=5, seq=seq)                               # truncated copy is a duplicate
    seq, _ = case.next_story(3)
    at[0] += 0
    story(0, 3, cut=3 + len(kw) + 2, seq=seq, step=0)         # truncated copy wins
    story(1, 3, seq=seq)                                      # whole copy in the same cycle, duplicate
    at[0] += 300
    for line, feed in ((0, 1), (1, 2)):                       # both lanes truncated in one cycle
        story(line, feed, cut=3 + len(kw) + 1, step=0)
    at[0] += 300
    for _ in range(30):
        line = rng_line = case.rng.randrange(2)
        story(rng_line, case.rng.randrange(3), cut=case.rng.choice([None, case.rng.randrange(len(text))]),
              category=case.rng.choice([5, 62]), step=case.rng.choice([40, 120, 300]))
    case.extra.append("drain 3000")
    return case


# USE CASES 2 TO 6

SLOT = 45                  # line cycles of a frame with a 256-byte headline at line rate
PLAIN_WORDS = range(218, 256)   # keywords that are no substring of another


def found_keywords(case, data, entries=None):
    folded = bytes(fold(data, entries or default_map()))
    return {kid for kid, word in case.keywords.items() if bytes(word) in folded}


def clean_text(case, length):
    """Lower-case words of at most `length` bytes that hold no keyword."""
    rng = case.rng
    while True:
        words, size = [], 0
        while size <= length:
            words.append("".join(rng.choice("bcdfgjkmpvwxz") for _ in range(rng.randint(2, 7))))
            size += len(words[-1]) + 1
        data = " ".join(words).encode()[:length]
        if not found_keywords(case, data):
            return data


def headline_with(case, words, ends, length=256):
    """A headline of `length` bytes whose keyword `words[i]` ends on byte ends[i], else no keyword."""
    data = bytearray(clean_text(case, length))
    for word, end in zip(words, ends):
        text = word.encode()
        data[end - len(text)] = 0x20
        data[end - len(text) + 1:end + 1] = text
        if end + 1 < length:
            data[end + 1] = 0x20
    return bytes(data)


def expect(case, *words):
    case.extra.append("expect " + " ".join(str(w) for w in words))


class Slots:
    """Frames of each line at fixed phases of the 45-cycle slot, so first orders never meet."""

    def __init__(self, case, start, phase=(0, 12)):
        self.case, self.cursor, self.phase = case, [start, start], phase

    def put(self, line, data, bad=False, delay=0):
        at = self.cursor[line] + delay
        slot = -(-(at - self.phase[line]) // SLOT)
        start = slot * SLOT + self.phase[line]
        self.case.add(line, data, start=start, bad_fcs=bad)
        self.cursor[line] = self.case.next_free[line]
        return start

    def sync(self):
        """Both lines continue from the same slot, line 1 twelve cycles after line 0."""
        start = -(-max(self.cursor) // SLOT) * SLOT
        self.cursor = [start, start + 1]


def plain_rules(case, length=32):
    for rid in range(256):
        add_rule(case, rid, [rid], length=length)


def case_uc2():
    case = Case("uc2_lines", 62, "Both lines at line rate: copies, gaps, a gap fill, FCS errors, truncation.")
    standard_filters(case)
    texts = keyword_set(case)
    plain_rules(case)
    flush_frames(case)
    rng = case.rng
    feed = 1
    slots = Slots(case, 300)

    def story(kid=None, end=200, after=0, length=256):
        seq, sid = case.next_story(feed)
        kid = rng.choice(PLAIN_WORDS) if kid is None else kid
        text = headline_with(case, [texts[kid]], [end], length)
        assert found_keywords(case, text) == {kid}
        data = frame(message(feed, 5, seq, sid, text, after=after), GROUPS[feed])
        return seq, sid, data

    # copies on both lines, sequences missing on one line, a gap on both and its fill
    stories = [story() for _ in range(40)]
    only1, only0, fill = {5, 17, 18}, {9, 25}, 30
    for i, (seq, sid, data) in enumerate(stories):
        if i not in only1 and i != fill:
            slots.put(0, data)
        if i not in only0 and i != fill:
            slots.put(1, data)
        if i == 36:
            slots.put(1, stories[fill][2])      # gap fill, in the middle of a line 0 story
        expect(case, "order", sid)

    # bad FCS while the 16-beat order is on the stream: ended with tuser, sequence reverted
    cut_kid = 250
    case.templates[cut_kid]["length"] = 128
    seq, sid = case.next_story(feed)
    text = clean_text(case, 40) + b" " + texts[cut_kid].encode()
    plain = len(frame(message(feed, 5, seq, sid, text), GROUPS[feed]))
    trigger = (plain - 1) // 8
    data = frame(message(feed, 5, seq, sid, text, after=8 * (trigger + 82) + 4 - plain), GROUPS[feed])
    assert (len(data) - 1) // 8 == trigger + 82
    slots.sync()
    slots.put(0, data, bad=True)
    slots.put(1, data)                          # its good copy arrives while it is in progress
    expect(case, "cut", sid)
    for _ in range(4):
        seq, sid, data = story()
        slots.put(0, data)
        slots.put(1, data)
        expect(case, "order", sid)

    # bad FCS long after the order left: unretractable, the sequence is closed
    seq, sid, data = story(after=1400)
    slots.sync()
    slots.put(0, data, bad=True)
    slots.put(1, data)
    expect(case, "order", sid)
    for _ in range(4):
        seq, sid, data = story()
        slots.put(1, data)
        slots.put(0, data)
        expect(case, "order", sid)

    # bit error in a sequence number: the copy wins a later sequence, fails its FCS and reverts
    good = [story() for _ in range(6)]
    seq, sid, data = good[0]
    bent = bytearray(data)
    bent[42 + 4 + 7] ^= 0x04 if not seq & 0x04 else 0x08   # a later sequence, in the window
    assert (seq & 0x0C) != 0x0C
    slots.sync()
    slots.put(0, data)
    slots.put(1, bytes(bent), bad=True)
    for seq, sid, data in good:
        expect(case, "order", sid)
    for seq, sid, data in good[1:]:
        slots.put(0, data)
        slots.put(1, data)

    # truncated frames: after the keyword (fires on the bytes received), and before it on the
    # late copy only (the whole copy has already won)
    seq, sid, data = story(end=120)
    slots.sync()
    slots.put(0, data[:74 + 160])
    slots.put(1, data)
    expect(case, "order", sid)
    seq, sid, data = story(end=200)
    slots.sync()
    slots.put(1, data)
    slots.put(0, data[:74 + 100], delay=SLOT)
    expect(case, "order", sid)
    for _ in range(6):
        seq, sid, data = story()
        slots.put(0, data)
        slots.put(1, data)
        expect(case, "order", sid)
    expect(case, "late", 0)
    case.extra.append("drain 3000")
    return case


def case_uc3():
    case = Case("uc3_rules", 72, "AND and NOT rules, masks, at-end, one-shot and re-arming rules, caps and the kill pin.")
    standard_filters(case)
    texts = keyword_set(case)
    w = lambda kid: texts[kid]
    add_rule(case, 10, [218, 219], length=32)
    add_rule(case, 11, [220, 221, 222], length=32)
    add_rule(case, 12, [223], excluded=[224], length=32)
    add_rule(case, 13, [225], mask=1 << 7, length=32)
    add_rule(case, 14, [226], at_end=True, length=32)
    add_rule(case, 15, [], at_end=True, mask=1 << 9, length=32)
    add_rule(case, 16, [227], rearm=False, length=32)
    add_rule(case, 17, [228], rearm=False, length=32)
    case.arm[0] &= ~(1 << 17)                   # one-shot and never armed
    add_rule(case, 18, [229], length=32)
    add_rule(case, 19, [230], rearm=False, length=32)
    for i in range(5):
        add_rule(case, 20 + i, [231 + i], length=32)
    add_rule(case, 30, [236], length=128)
    case.caps = (3, 65535)
    flush_frames(case)
    at = [300]

    def story(words, ends, category=5, length=120, after=0, bad=False, cut=None, expect_rules=None):
        seq, sid = case.next_story(0)
        text = headline_with(case, [w(k) for k in words], ends, length)
        assert found_keywords(case, text) == set(words), (words, found_keywords(case, text))
        data = frame(message(0, category, seq, sid, text, after=after), GROUPS[0])
        if cut is not None:
            data = data[:cut]
        start = case.add(0, data, start=at[0], bad_fcs=bad)
        at[0] += 300
        if expect_rules is not None:
            if expect_rules:
                expect(case, "rules", sid, *expect_rules)
            else:
                expect(case, "none", sid)
        return start, sid, data

    story([218, 219], [30, 60], expect_rules=[10])          # AND
    story([218], [30], expect_rules=[])
    story([221, 222, 220], [20, 50, 90], expect_rules=[11])
    story([223], [40], expect_rules=[12])                  # NOT
    story([224, 223], [20, 60], expect_rules=[])
    story([223, 224], [20, 60], expect_rules=[12])         # the excluded word comes too late
    story([225], [40], category=7, expect_rules=[13])      # category mask
    story([225], [40], category=3, expect_rules=[])
    story([226], [40], expect_rules=[14])                  # at headline end
    story([], [], category=9, expect_rules=[15])           # at-end rule on category alone
    story([], [], category=9, length=200, cut=74 + 100, expect_rules=[])   # truncated: no at-end test
    story([227], [40], expect_rules=[16])                  # one-shot
    story([227], [40], expect_rules=[])
    story([228], [40], expect_rules=[])                    # one-shot, not armed
    story([229], [40], expect_rules=[18])                  # re-arming
    story([229], [40], expect_rules=[18])
    # one-shot rule whose order is retracted before it starts: the FCS verdict comes first,
    # and the rule is armed again for the next story
    story([230], [110], length=112, bad=True, expect_rules=[])
    story([230], [40], expect_rules=[19])
    # five rules of one story against a per-story cap of 3
    story([231, 232, 233, 234, 235], [20, 40, 60, 80, 100], expect_rules=[20, 21, 22])
    expect(case, "counter", 20, 2)                          # CAP_STORY
    # kill pin while a 16-beat order is on the stream, 5 beats after its first
    start, sid, data = story([236], [40])
    trigger = (74 + 40) // 8
    case.extra.append("kill 0 %d" % (start + trigger + 80 + 5))
    expect(case, "cut", sid)
    story([236], [40], expect_rules=[])
    expect(case, "kill_stop", 4)
    case.extra.append("drain 3000")
    return case


def case_uc6():
    case = Case("uc6_stamps", 82, "Stamps across a forward ToD step and a second boundary, per-second cap.")
    standard_filters(case)
    texts = keyword_set(case)
    random_rules(case)
    case.caps = (255, 400)                     # reached only after the step restarts the count
    flush_frames(case)
    random_traffic(case, texts, 260)
    # 1.5 s forward in mid-traffic: the seconds field moves by one and the fraction by half
    case.extra.append("tod_step 0 %d %d" % (case.lines[0][120][1], 1_500_000_000_000))
    case.extra.append("drain 3000")
    return case


def single_stories(case, texts, at, count, line=0, feed=0, step=SLOT * 2, length=32, segment=0):
    """Stories of one plain keyword at byte 40, one a slot pair apart; returns (start, story ID)."""
    out = []
    for i in range(count):
        seq, sid = case.next_story(feed)
        kid = case.rng.choice(PLAIN_WORDS)
        text = headline_with(case, [texts[kid]], [40], 120)
        case.templates[kid]["length"] = length
        start = case.add(line, frame(message(feed, 5, seq, sid, text), GROUPS[feed]), start=at + i * step,
                         segment=segment)
        out.append((start, sid))
    return out


def case_reset_line():
    case = Case("rst_line_order", 91, "Line reset while an order is on the stream, a frame in the first cycle after it.")
    standard_filters(case)
    texts = keyword_set(case)
    plain_rules(case, length=128)
    flush_frames(case)
    before = single_stories(case, texts, 300, 6, length=128)
    for _, sid in before[:-1]:
        expect(case, "order", sid)
    expect(case, "cut", before[-1][1])               # cut by the reset, closed by the error beat
    start = before[-1][0]
    reset_at = start + (74 + 40) // 8 + 80 + 6          # 16-beat order, 6 beats in
    case.extra.append("reset line 0 %d 20" % reset_at)
    # frames on both lines through the reset, and one presented in the first cycle after it
    # the line 1 frame's tlast comes after the reset, so its port discards only the rest of it
    case.add(1, frame(message(2, 5, 9, 9, clean_text(case, 240)), GROUPS[2]), start=reset_at - 3)
    case.add(0, frame(message(2, 5, 10, 10, texts[221].encode()), GROUPS[2]), start=reset_at + 20 + 2)
    for _, sid in single_stories(case, texts, 400, 6, line=1, feed=3, length=128, segment=1):
        expect(case, "order", sid)
    expect(case, "late", 0)
    case.extra.append("drain 3000")
    return case


def case_reset_host():
    case = Case("rst_host_traffic", 92, "Host reset in mid-traffic; the line path keeps firing at N.")
    standard_filters(case)
    texts = keyword_set(case)
    plain_rules(case)
    flush_frames(case)
    stories = single_stories(case, texts, 300, 40, line=0, feed=0)
    stories += single_stories(case, texts, 300 + SLOT, 40, line=1, feed=2)
    for _, sid in stories:
        expect(case, "order", sid)
    expect(case, "late", 0)
    case.extra.append("reset host 0 %d 60" % (300 + 20 * SLOT * 2 + 7))
    case.extra.append("drain 3000")
    return case


def case_uc3_kill_register():
    case = Case("uc3_kill_reg", 73, "Kill switch set by the KILL register while orders are on the stream.")
    standard_filters(case)
    texts = keyword_set(case)
    for i in range(5):
        add_rule(case, 20 + i, [231 + i], length=128)
    flush_frames(case)
    at = 300
    for i in range(4):
        seq, sid = case.next_story(0)
        text = headline_with(case, [texts[231]], [40], 120)
        case.add(0, frame(message(0, 5, seq, sid, text), GROUPS[0]), start=at)
        expect(case, "order", sid)
        at += 300
    # five 16-beat orders back to back from trigger + 80; the register write lands among them
    seq, sid = case.next_story(0)
    words = [231, 232, 233, 234, 235]
    text = headline_with(case, [texts[k] for k in words], [20, 30, 40, 50, 60], 120)
    assert found_keywords(case, text) == set(words)
    start = case.add(0, frame(message(0, 5, seq, sid, text), GROUPS[0]), start=at)
    case.extra.append("kill_write 0 %d" % (start + (74 + 20) // 8 + 80 + 10))
    seq, sid = case.next_story(0)
    text = headline_with(case, [texts[231]], [40], 120)
    case.add(0, frame(message(0, 5, seq, sid, text), GROUPS[0]), start=at + 600)
    expect(case, "none", sid)
    case.extra.append("drain 3000")
    return case


def case_uc6_exact():
    case = Case("uc6_exact", 83, "Single fires across a ToD step and a second boundary, with gap and trunc events.")
    standard_filters(case)
    texts = keyword_set(case)
    plain_rules(case)
    flush_frames(case)
    rng = case.rng
    for i in range(170):
        seq, sid = case.next_story(1)
        if i % 17 == 5:
            case.seq[1] += 2                                # a gap before the next story
        kid = rng.choice(PLAIN_WORDS)
        text = headline_with(case, [texts[kid]], [rng.randrange(20, 120)], 128)
        data = frame(message(1, 5, seq, sid, text), GROUPS[1])
        if i % 23 == 7:
            data = data[:74 + 10]                           # ends before its keyword
            expect(case, "none", sid)
        else:
            expect(case, "order", sid)
        case.add(0, data, start=300 + 2 * SLOT * i)
        case.add(1, data, start=300 + 2 * SLOT * i + 57)   # the copy, dropped as a duplicate
    expect(case, "late", 0)
    # the seconds field turns at line period 20,000, about 11,500 cycles into the traffic; the
    # 1.5 s step forward comes 2,300 cycles later, between the two copies of a story
    case.extra.append("tod_step 0 %d %d" % (300 + 2 * SLOT * 150 + 20, 1_500_000_000_000))
    case.extra.append("drain 3000")
    return case


def case_uc4_reload():
    case = Case("uc4_reload", 84, "The same tables reloaded and committed twice during traffic, a line reset in a third load.")
    standard_filters(case)
    texts = keyword_set(case)
    plain_rules(case)
    flush_frames(case)
    rng = case.rng

    def stories(count, segment, feed):
        for i in range(count):
            seq, sid = case.next_story(feed)
            kid = rng.choice(PLAIN_WORDS)
            text = headline_with(case, [texts[kid]], [rng.randrange(20, 120)], 128)
            data = frame(message(feed, 5, seq, sid, text), GROUPS[feed])
            case.add(0, data, start=300 + 2 * SLOT * i, segment=segment)
            case.add(1, data, start=300 + 2 * SLOT * i + 57, segment=segment)
            expect(case, "order", sid)

    # each load takes about 8,000 line cycles, so both commits land among stories
    stories(205, 0, 1)
    case.extra.append("reload 0 1000")
    case.extra.append("reload 0 10000")
    case.extra.append("reload 0 19500")
    case.extra.append("reset line 0 22000 40")                 # in the middle of the third load
    # each port drops the first frame it sees after the reset, so a filler frame goes first
    for line in (0, 1):
        case.add(line, frame(b"\x00" * 40, 0x0A000001), start=0, segment=1)
    stories(20, 1, 2)
    expect(case, "reloads", 2)
    expect(case, "late", 0)
    case.extra.append("drain 3000")
    return case


def case_uc4_image(name="uc4_image", seed=94, dma=None):
    """With dma the loads and their commit records go over H2C0, whose read latency makes a
    commit's window up to 1,800 cycles long, so every commit gets a gap of 2,500 cycles without
    headers, and commits 4 and 5 together one of 5,000."""
    case = Case(name, seed, "Image A, image B committed while long stories of A are in flight on both lines, then "
                            "image A again with a third template version, settings, and a commit behind writes "
                            "that wait for the copies in use." + (" Tables over H2C0." if dma else ""))
    standard_filters(case)
    rng = case.rng
    words = {1: "alpha", 2: "bravo", 3: "delta", 4: "echo", 5: "zulu", 10: "kilo", 11: "lima", 20: "oscar",
             21: "papa"}
    only_a, only_b = (10, 11), (20, 21)
    for kid in (1, 2, 3, 4, 5, 10, 11):
        add_keyword(case, kid, words[kid])
    # rules by bank: (required, excluded, at_end, rearm) for A and B, None when disabled
    bank_a = {1: ([1], [], False, False), 2: ([2], [], False, True), 3: ([3], [], False, False),
              4: ([4], [], False, True), 5: ([10], [], False, True), 6: ([20], [], False, True),
              7: ([4], [21], True, True), 8: ([11], [], False, True)}
    # "zulu" ends only the stories that straddle a commit with seven 128-byte orders, so the first
    # orders of the stories after the commit cut them and they are replayed
    long_rules = range(9, 16)
    for rid in long_rules:
        bank_a[rid] = ([5], [], True, True)
    bank_b = dict(bank_a)
    bank_b.update({1: ([1], [], False, True), 2: ([2], [], False, False), 3: None, 8: ([21], [], False, True)})
    tags = {"A": 0xA0, "B": 0xB0, "C": 0xC0, "D": 0xC0, "E": 0xC0, "F": 0xD0}

    def rule_line(load, rid, spec):
        if spec is None:
            return "load_rule %d %d 0 0 0 -1 -1 -1 -1 -1 -1 0 %d" % (load, rid, rid)
        req, exc, at_end, rearm = spec
        refs = (req + [-1] * 4)[:4] + (exc + [-1] * 2)[:2]
        return "load_rule %d %d 1 %d %d %s %x %d" % (load, rid, int(at_end), int(rearm), " ".join(map(str, refs)),
                                                    (1 << 64) - 1, rid)

    made = {}

    def template_data(rid, tag):
        """The same bytes for every load of one template version."""
        if (rid, tag) not in made:
            data = bytearray(rng.getrandbits(8) for _ in range(128))
            data[16], data[25] = rid, tag
            made[rid, tag] = bytes(data)
        return made[rid, tag]

    def template_line(load, rid, tag):
        length = 128 if rid in long_rules else 40
        return "load_template %d %d %d 17 8 0 %s" % (load, rid, length, template_data(rid, tag)[:length].hex())

    def symbols(kid):
        return ",".join(str(s) for s in fold(words[kid].encode(), default_map()))

    def map_line(load, entries):
        return "load_map %d 1 %s" % (load, "".join("%02x" % ((a << 6) | s) for a, s in entries))

    # map B of feed 1 folds "z" to "o", so "zulu" is no keyword on line 0 under it
    map_b = default_map()
    map_b[ord("z")] = (EMIT, ord("o") - 0x60)

    # template byte 25 marks the version, so the orders show which tables a story used
    for rid, spec in bank_a.items():
        add_rule(case, rid, spec[0], spec[1], spec[2], spec[3], length=128 if rid in long_rules else 40)
        case.templates[rid]["data"] = template_data(rid, tags["A"])
    case.arm = [(1 << 1) | (1 << 3), 0, 0, 0]     # one-shot rules 1 and 3 armed, not rule 2

    # traffic: line 0 carries feed 1, line 1 feed 2, both back to back with 930-byte frames, so a
    # header is decided every 121 cycles on each line and 110 cycles in between hold none
    def story(line, feed, texts, ends):
        seq, sid = case.next_story(feed)
        data = frame(message(feed, 5, seq, sid, headline_with(case, texts, ends), after=600), GROUPS[feed])
        return sid, data

    flush_frames(case)
    at = [400, 403]
    plan = []               # (phase, story ID, index, line) of every story
    commits = []
    texts = {"A": ["echo", "alpha", "bravo", "delta", "kilo", "oscar"],
             "B": ["echo", "alpha", "bravo", "oscar", "kilo", "papa"],
             "C": ["echo", "alpha", "bravo", "delta", "lima", "oscar"]}
    ends = [30, 60, 90, 120, 236, 250]
    phase = "A"
    for i in range(56):
        for line, feed in ((0, 1), (1, 2)):
            chosen, places = texts["C" if phase in "DE" else "B" if phase == "F" else phase], ends
            if i % 3 == 1:
                chosen, places = chosen[:1] + chosen[4:], ends[:1] + ends[4:]
            if i in (12, 26, 49):
                chosen, places = chosen + ["zulu"], places + [200]
            sid, data = story(line, feed, chosen, places)
            start = case.add(line, data, start=at[line])
            at[line] = case.next_free[line]
            plan.append((phase, sid, i, line))
        # commits 1 and 2 come just after the headers of stories 12 and 26 (line 0 at frame beat 9,
        # line 1 three cycles later), which straddle them on both lines
        if i in (12, 26):
            commits.append(start + 11 + 3)
            phase = "B" if i == 12 else "C"
            if dma:
                at = [commits[-1] + 2500, commits[-1] + 2503]
        if i == 35:
            # commit 3 changes only the settings, in a gap without headers or orders
            commits.append(max(at) + 1500)
            at = [commits[-1] + (2500 if dma else 800), commits[-1] + (2503 if dma else 803)]
            phase = "D"
        if i == 43:
            phase = "E"
        if i == 49:
            # commit 4 after the headers of stories 49, then a gap: load 5 writes the copies those
            # stories still use, so its commit waits behind the writes
            commits.append(start + 11 + 3)
            at = [commits[-1] + (5000 if dma else 1200), commits[-1] + (5003 if dma else 1203)]
            phase = "F"

    # load 1: image B, bank B, template version B
    case.extra.append("load 1 0 200")
    for kid in only_a:
        case.extra.append("load_keyword 1 %d none" % kid)
    for kid in only_b:
        case.extra.append("load_keyword 1 %d %s" % (kid, symbols(kid)))
    for rid, spec in bank_b.items():
        case.extra.append(rule_line(1, rid, spec))
        case.extra.append(template_line(1, rid, tags["B"]))
    case.extra.append(map_line(1, map_b))
    case.extra.append("load_arm 1 4 0 0 0")                      # rule 2, one-shot in bank B
    case.extra.append("commit 1 0 %d f" % commits[0])
    # load 2, written while stories of A still hold the shadow copies: image A and bank A again,
    # a third template version
    case.extra.append("load 2 0 %d" % commits[0])
    for kid in only_a:
        case.extra.append("load_keyword 2 %d %s" % (kid, symbols(kid)))
    for kid in only_b:
        case.extra.append("load_keyword 2 %d none" % kid)
    for rid, spec in bank_a.items():
        case.extra.append(rule_line(2, rid, spec))
        case.extra.append(template_line(2, rid, tags["C"]))
    case.extra.append(map_line(2, default_map()))
    case.extra.append("load_arm 2 8 0 0 0")                      # rule 3, one-shot in bank A again
    case.extra.append("commit 2 0 %d f" % commits[1])
    # load 3: a new ORDER_ID and a per-story cap of 3, settings only
    case.extra.append("load 3 0 %d" % commits[1])
    case.extra.append("load_order_id 3 6000000000000000")
    case.extra.append("load_caps 3 3 65535")
    case.extra.append("commit 3 0 %d 10" % commits[2])
    # load 4: image B, bank B and template version B again
    case.extra.append("load 4 0 %d" % commits[2])
    for kid in only_a:
        case.extra.append("load_keyword 4 %d none" % kid)
    for kid in only_b:
        case.extra.append("load_keyword 4 %d %s" % (kid, symbols(kid)))
    for rid, spec in bank_b.items():
        case.extra.append(rule_line(4, rid, spec))
        case.extra.append(template_line(4, rid, tags["B"]))
    case.extra.append("commit 4 0 %d f" % commits[3])
    # load 5, a fourth version of the short templates alone (the long ones as the shadow copy
    # already holds them, so the load is short), written with its commit right behind while the
    # stories of commit 4 still hold the shadow copy, so the commit lands well after its issue
    case.extra.append("load 5 0 %d" % commits[3])
    for rid in bank_b:
        case.extra.append(template_line(5, rid, tags["C" if rid in long_rules else "F"]))
    case.extra.append("commit 5 0 %d 1" % commits[3])

    # which tables each story used, read from its orders: the template mark, and for the stories
    # that straddle commits 1 and 2 the rules, which show the keywords the image and map found
    for phase, sid, i, line in plan:
        expect(case, "version", sid, "%x" % tags[phase])
        if i == 12:
            expect(case, "rules", sid, 4, 2, 5, 7, *long_rules)
        if i == 26:
            expect(case, "rules", sid, 4, 1, 6, 8, *(long_rules if line else ()))
        if i == 49:
            expect(case, "rules", sid, 4, 8, 7)       # capped at three orders
        if i == 50:
            expect(case, "rules", sid, 4, 1, 6)
    case.extra.append("drain 3000")
    if dma:
        case.extra.append("dma " + dma)
    return case


def rule_line(prefix, rid, r):
    refs = [(-1 if x is None else x) for x in r["required"] + r["excluded"]]
    return "%s %d %d %d %d %s %x %d" % (prefix, rid, 1, r["at_end"], r["rearm"], " ".join(str(x) for x in refs),
                                         r["mask"], r["template"])


def template_line(prefix, tid, t):
    return "%s %d %d %d %d %d %s" % (prefix, tid, t["length"], t["order_id"], t["story_id"], t["trigger"],
                                     t["data"][:t["length"]].hex())


def order_bytes_expect(case, rule, template, sids):
    """Every order of `rule` of these story IDs carries this template version."""
    if sids:
        expect(case, "bytes", rule, template["length"], template["data"][:template["length"]].hex(),
               *sorted(set(sids)))


def case_uc4_template(name="uc4_template", seed=85, dma=None):
    """With dma the loads go over H2C0 with their commit records, which makes a commit's window up
    to 1,800 cycles long. The gaps without headers are then 2,500 and 3,500 cycles, and a long
    ord_tready stall keeps the old further orders queued across the first commit."""
    case = Case(name, seed, "One template number reloaded twice during traffic, a write that waits for its copy, "
                            "ARM writes and a re-arm." + (" Tables over H2C0." if dma else ""))
    standard_filters(case)
    rng = case.rng
    target = 200
    firsts = ["kf" + c for c in "abcdefgh"]
    furthers = ["zp" + c for c in "abcdefgh"]
    for i, word in enumerate(firsts):
        add_keyword(case, 1 + i, word)
        add_rule(case, 1 + i, [1 + i], length=rng.randint(26, 32))
    for i, word in enumerate(furthers):
        add_keyword(case, target + i, word)
        add_rule(case, target + i, [target + i], length=128)
    add_keyword(case, 9, "kfi")
    add_rule(case, 9, [9], rearm=False, length=32)
    add_keyword(case, 10, "kfj")
    add_rule(case, 10, [10], rearm=False, length=32)
    case.arm[0] &= ~(1 << 10)                       # armed by the ARM write after the first commit

    # three versions of the target template, tagged at byte 25
    versions = [case.templates[target]]
    for tag, length in ((2, 72), (3, 100)):
        data = bytearray(rng.getrandbits(8) for _ in range(128))
        data[16] = target
        data[25] = tag
        versions.append(dict(versions[0], length=length, data=bytes(data)))
    data = bytearray(versions[0]["data"])
    data[25] = 1
    versions[0] = case.templates[target] = dict(versions[0], data=bytes(data))
    rules_new = dict(case.rules[target + 7], required=[target, None, None, None])

    flush_frames(case)
    with_target = {version: [] for version in range(3)}
    burst_sids = {version: [] for version in range(3)}

    def story(line, words, start=None, after=0, bad=False):
        feed = 0 if line == 0 else 2
        seq, sid = case.next_story(feed)
        text = " ".join(words).encode()[:16].ljust(16, b" ")
        case.add(line, frame(message(feed, 5, seq, sid, text, after=after), GROUPS[feed]), start=start, bad_fcs=bad)
        return sid

    def burst(version, count, at, share=0.85, extras=(0, 1, 1), lines=(0, 1), spacing=0):
        """Stories at line rate (or `spacing` cycles apart), line 1 seven cycles behind, each with a
        first order and, in most, 128-byte further orders of the target and one more rule."""
        case.next_free = [max(case.next_free[0], at), max(case.next_free[1], at + 7)]
        for n in range(count):
            for line in lines:
                words = [rng.choice(firsts)]
                extra = rng.sample(furthers[1:], rng.choice(extras))
                words += ([furthers[0]] if rng.random() < share or not extra else []) + extra
                start = at + n * spacing if spacing else None
                sid = story(line, words, start=start, after=64)
                burst_sids[version].append(sid)
                # rule 207 answers keyword 207 in the first bank and keyword 200 in the second
                fired = {1 + firsts.index(words[0])} | {target + furthers.index(w) for w in words[1:]}
                if version > 0:
                    fired.discard(target + 7)
                    if furthers[0] in words:
                        fired.add(target + 7)
                expect(case, "rules", sid, *sorted(fired))
                if furthers[0] in words:
                    with_target[version].append(sid)

    def quiet(until):
        """Long frames of no story on both lines, so they carry traffic while no header is decided."""
        for line in (0, 1):
            while case.next_free[line] < until:
                case.add(line, frame(b"\x00" * 900, 0x0A000001), start=case.next_free[line])

    # version 1: the load of version 2 goes on meanwhile, into the free copy. Rule 9 fires once
    # and is then cleared, rule 10 is not armed yet.
    case.extra.append("load 1 0 0")
    case.extra.append(template_line("load_template 1", target, versions[1]))
    case.extra.append(rule_line("load_rule 1", target + 7, rules_new))
    case.extra.append("load_arm 1 %x 0 0 0" % (1 << 10))
    expect(case, "order", story(0, ["kfi"], start=300))
    expect(case, "none", story(1, ["kfj"], start=400))
    expect(case, "none", story(0, ["kfi"], start=600))
    # a long frame with a bad FCS: its first order is sent whole before the verdict, so the
    # decision is close, the further order being sent is cut and the queued one dropped
    retracted = story(0, ["kfa", "zpa", "zpb"], start=1100, after=700, bad=True)
    expect(case, "rules", retracted, 1)
    burst(0, 6 if dma else 8, 1200)

    # first commit while the burst's orders are queued, sent and replayed, with no header near it
    commit_one = case.next_free[0] + 40
    case.extra.append("commit 1 0 %d 3" % commit_one)

    # version 2: first orders spaced so that each cuts an old further order, and old replays
    # follow the commit
    gap = 2500 if dma else 80
    stall = case.next_free[0] + 300                 # once the burst's first orders are sent
    burst(1, 7, commit_one + gap, share=0.5, extras=(0,), lines=(0,), spacing=33)
    if dma:
        case.extra.append("tready stall %d %d" % (stall, commit_one + gap + 90 - stall))

    # the target written again into the copy the old orders still read: the writes wait, and the
    # commit right behind them with them, while no header comes. The first orders of the last
    # stories above still cut old further orders meanwhile.
    load_two = case.next_free[0] + 7
    case.extra.append("load 2 0 %d" % load_two)
    case.extra.append(template_line("load_template 2", target, versions[2]))
    case.extra.append("load_arm 2 %x 0 0 0" % (1 << 9))
    case.extra.append("commit 2 0 %d 1" % load_two)
    quiet(load_two + (3500 if dma else 1000))

    # version 3: rule 10 armed by the first ARM write, rule 9 by the second, then a retraction
    # that arms it again, a fire that clears it, and a story that finds it cleared
    after_two = load_two + (3500 if dma else 1000)
    expect(case, "order", story(1, ["kfj"], start=after_two))
    burst(2, 4, after_two + 100)
    expect(case, "none", story(0, ["kfi"], start=case.next_free[0] + 300, bad=True))
    expect(case, "order", story(0, ["kfi"], start=case.next_free[0] + 300))
    expect(case, "none", story(0, ["kfi"], start=case.next_free[0] + 300))
    burst(2, 2, case.next_free[0] + 200)
    expect(case, "counter", 23, 0)                 # QUEUE_FULL: every order of a story is created
    # old orders go on after the first commit, replays among them, and after the second load's
    # writes are issued, but none starts once the second commit is counted
    expect(case, "started", 1, "to", 8, 999, 2, *burst_sids[0])
    expect(case, "started", 2, "from", 2, 999, 1, *burst_sids[0])
    expect(case, "started", 2, "to", 0, 0, 0, *burst_sids[0])

    for version in range(3):
        order_bytes_expect(case, target, versions[version], with_target[version])
    case.extra.append("tready random 5 85")
    case.extra.append("drain 3000")
    if dma:
        case.extra.append("dma " + dma)
    return case


def case_uc4_map():
    case = Case("uc4_map", 86, "A map reload and settings commits during traffic: filter, caps and the order ID base.")
    standard_filters(case)
    rng = case.rng
    firsts = ["kf" + c for c in "abcdefgh"]
    furthers = ["zp" + c for c in "abcd"]
    for i, word in enumerate(firsts):
        add_keyword(case, 1 + i, word)
        add_rule(case, 1 + i, [1 + i], length=rng.randint(26, 32))
    for i, word in enumerate(furthers):
        add_keyword(case, 200 + i, word)
        add_rule(case, 200 + i, [200 + i], length=40)
    flush_frames(case)
    # feed 1's new map folds '#' like 'k', so "#fa" holds keyword 1 only under it
    new_map = default_map()
    new_map[ord("#")] = new_map[ord("k")]

    def story(line, feed, words, start):
        seq, sid = case.next_story(feed)
        text = " ".join(words).encode()[:16].ljust(16, b" ")
        case.add(line, frame(message(feed, 5, seq, sid, text), GROUPS[feed]), start=start)
        return sid

    # client order IDs in start order: each story's orders start before the next story's
    next_id = [case.order_id]

    def ids(count):
        out = ["%x" % (next_id[0] + i) for i in range(count)]
        next_id[0] += count
        return out

    # every order of the case starts in one second of the ToD, so the per-second count never restarts
    started = [0]

    def take(count, settings):
        """Client order IDs of those of `count` orders of one story that start under both caps."""
        count = min(count, settings["cap"], max(0, settings["second"] - started[0]))
        started[0] += count
        return ids(count)

    def expect_ids(sid, taken):
        if taken:
            expect(case, "order_ids", sid, *taken)
        else:
            expect(case, "none", sid)

    def round_of(at, settings):
        """One story of each kind, 200 cycles apart, none of whose orders meet."""
        picks = rng.sample(firsts[1:], 3)
        hashed = story(0, 1, ["#fa"], at)
        plain = story(0, 1, [picks[0]], at + 200)
        filtered = story(1, 3, [picks[1]], at + 400)
        many = story(0, 0, [picks[2]] + furthers[:3], at + 600)
        expect_ids(hashed, take(1, settings) if settings["map"] else [])
        expect_ids(plain, take(1, settings))
        expect_ids(filtered, [] if settings["filter_off"] else take(1, settings))
        taken = take(4, settings)
        if taken:
            expect(case, "rules", many, *([1 + firsts.index(picks[2])] + [200, 201, 202])[:len(taken)])
        expect_ids(many, taken)
        return at + 800

    # the map and settings load goes on during the first round; the commit finds both lines quiet
    case.extra.append("load 1 0 0")
    case.extra.append("load_map 1 1 %s" % "".join("%02x" % ((a << 6) | sym) for a, sym in new_map))
    case.extra.append("load_filter_off 1 3")
    case.extra.append("load_caps 1 2 65535")
    case.extra.append("load_order_id 1 %x" % 0x7000_0000_0000_0100)
    at = 300
    for _ in range(3):
        at = round_of(at, dict(map=False, filter_off=False, cap=255, second=65535))
    case.extra.append("commit 1 0 %d 14" % (at + 200))
    next_id[0] = 0x7000_0000_0000_0100              # restarts, as the base changed
    at += 700
    for _ in range(3):
        at = round_of(at, dict(map=True, filter_off=True, cap=2, second=65535))
    # the per-story cap back to 255 and a per-second cap of 40, which the 30 orders of this
    # second so far count against, with the same order ID base: the counter goes on
    case.extra.append("load 2 0 %d" % (at - 1600))
    case.extra.append("load_caps 2 255 40")
    case.extra.append("commit 2 0 %d 10" % (at + 200))
    at += 700
    for _ in range(3):
        at = round_of(at, dict(map=True, filter_off=True, cap=255, second=40))
    case.extra.append("drain 3000")
    return case


# Line cycles from the cycle a commit is due in its segment to its apply cycle, over BAR0 in
# simulation as the access log of uc4_apply shows, and from a frame's start to its header decision
APPLY_DELAY = 28
SETTINGS_DELAY = 29         # more for a settings commit, whose 18 settings records go first
HEADER_DECIDED = 11
FILTER_DECIDED = 6          # from a frame's start to its filter step, after the beat that ends the UDP header
ARM_FIRST_FIRE = 44         # from the cycle a commit with ARM words is due to the first fire that sees them


def case_uc4_apply():
    """Headers decided in the cycle before, of and after the apply cycle of an image, a map, a rule
    bank and a template commit, on both lines, and an ARM write, after a commit that flips nothing,
    landing among releases of the rule it arms."""
    case = Case("uc4_apply", 88, "Headers at the apply cycle of image, map, rule-bank and template commits, and an "
                                 "ARM write among releases of the rule it arms.")
    standard_filters(case)
    words = {1: "gold", 2: "silver", 3: "kfa", 4: "plum", 6: "iron", 7: "zq"}
    for kid, word in words.items():
        add_keyword(case, kid, word)
    del case.keywords[2]                        # image B only
    for rid in (1, 2, 3, 4, 6):
        add_rule(case, rid, [rid], length=32)
    add_rule(case, 7, [7], rearm=False, length=32)
    case.arm = [0, 0, 0, 0]                     # rule 7 waits for the ARM write
    flush_frames(case)

    def story(line, feed, text, start):
        seq, sid = case.next_story(feed)
        data = text.encode().ljust(32, b" ")
        case.add(line, frame(message(feed, 5, seq, sid, data), GROUPS[feed]), start=start)
        return sid

    # image B drops gold for silver, feed 1's new map folds '#' like 'k', the new rule bank moves
    # plum from rule 4 to rule 5, and template 6 gets new data
    new_map = default_map()
    new_map[ord("#")] = new_map[ord("k")]
    def new_data(rid):
        data = bytearray(case.rng.getrandbits(8) for _ in range(128))
        data[16] = rid
        return bytes(data)

    rule5 = dict(case.rules[4], template=5)
    case.templates[5] = dict(case.templates[4], data=new_data(5))
    template6 = dict(case.templates[6], data=new_data(6))
    loads = [
        (8, ["load_keyword 1 1 none",
             "load_keyword 1 2 %s" % ",".join(str(x) for x in fold(b"silver", default_map()))],
         (0, "gold silver"), (0, "silver gold")),
        (4, ["load_map 2 1 %s" % "".join("%02x" % ((a << 6) | sym) for a, sym in new_map)],
         (1, "#fa plum"), (1, "plum #fa")),
        (2, ["load_rule 3 4 0 0 1 4 -1 -1 -1 -1 -1 0 4", rule_line("load_rule 3", 5, rule5)],
         (0, "plum"), (2, "plum")),
        (1, [template_line("load_template 4", 6, template6)],
         (0, "iron"), (3, "iron")),
    ]
    # headers of line 0 and line 1 at these offsets from each apply cycle
    offsets = [(-1, 0), (-1, 1), (0, -1), (-1, 1)]
    at = 400
    for line in (0, 1):
        story(line, 0, "gold silver plum iron zq", at + 13 * line)
    for k, (bits, lines, first, second) in enumerate(loads):
        case.extra.append("load %d 0 %d" % (k + 1, at))
        case.extra.extend(lines)
        commit = at + 1500
        case.extra.append("commit %d 0 %d %x" % (k + 1, commit, bits))
        apply = commit + APPLY_DELAY
        for line, (feed, text) in enumerate((first, second)):
            story(line, feed, text, apply + offsets[k][line] - HEADER_DECIDED)
        at = commit + 300
    # a commit that flips nothing, then its ARM words set rule 7 while both lines carry the rule's
    # keyword in every headline beat, line 1 half a frame behind line 0
    case.extra.append("load 5 0 %d" % at)
    case.extra.append("load_arm 5 80 0 0 0")
    commit = at + 1500
    case.extra.append("commit 5 0 %d 0" % commit)
    first_trigger = commit + ARM_FIRST_FIRE - 77
    for line in (0, 1):
        start = first_trigger - 120 + 22 * line
        for _ in range(5):
            seq, sid = case.next_story(0)
            start = case.add(line, frame(message(0, 5, seq, sid, b"zq " * 85), GROUPS[0]), start=start)
            start = None
    expect(case, "apply_headers")
    expect(case, "apply_fires")
    case.extra.append("drain 3000")
    return case


def case_uc4_apply_filter():
    """Filter entry 3 turned off and on again by settings commits, with frames of feed 3 whose filter
    step falls in the cycle before, of and after each apply cycle."""
    case = Case("uc4_apply_filter", 89, "Frames whose filter step falls in the cycle before, of and after the apply "
                                        "cycle of settings commits that turn a filter entry off and on.")
    standard_filters(case)
    add_keyword(case, 4, "plum")
    add_rule(case, 4, [4], length=32)
    flush_frames(case)
    at = 400
    for k, (change, offsets) in enumerate((("load_filter_off 1 3", (-1, 0)),
                                           ("load_filter 2 3 3 3 %d %x" % (PORT, GROUPS[3]), (1, -1)))):
        case.extra.append("load %d 0 %d" % (k + 1, at))
        case.extra.append(change)
        commit = at + 1500
        case.extra.append("commit %d 0 %d 10" % (k + 1, commit))
        apply = commit + APPLY_DELAY + SETTINGS_DELAY
        for line in (0, 1):
            seq, sid = case.next_story(3)
            data = b"plum".ljust(32, b" ")
            start = apply + offsets[line] - FILTER_DECIDED
            case.add(line, frame(message(3, 5, seq, sid, data), GROUPS[3]), start=start)
        at = commit + 300
    case.extra.append("drain 3000")
    return case


def case_uc4_apply_settings():
    """Three settings commits of a new ORDER_ID, with one first order picked in the cycle before, of
    and after the apply cycle of each in turn, so that no two orders meet."""
    case = Case("uc4_apply_settings", 90, "First orders picked in the cycle before, of and after the apply cycle of "
                                          "settings commits that change ORDER_ID.")
    standard_filters(case)
    add_keyword(case, 4, "plum")
    add_rule(case, 4, [4], length=32)
    flush_frames(case)
    at = 400
    base = case.order_id
    for k, offset in enumerate((-1, 0, 1)):
        case.extra.append("load %d 0 %d" % (k + 1, at))
        new_base = 0x7000_0000_0000_0000 + (k << 32)
        case.extra.append("load_order_id %d %x" % (k + 1, new_base))
        commit = at + 1500
        case.extra.append("commit %d 0 %d 10" % (k + 1, commit))
        apply = commit + APPLY_DELAY + SETTINGS_DELAY
        line = k % 2
        seq, sid = case.next_story(line)
        # the order is picked 2 cycles before its slot, its trigger is the header beat
        start = apply + offset + 2 - 80 - (HEADER_DECIDED - 2)
        case.add(line, frame(message(line, 5, seq, sid, b"plum".ljust(32, b" ")), GROUPS[line]), start=start)
        # each base gives one order, so the order's ID is the base active at its pick
        expect(case, "order_ids", sid, "%x" % (new_base if offset >= 0 else base))
        base = new_base
        at = commit + 300
    case.extra.append("drain 3000")
    return case


# LINE PORTS AND REGISTERS

def small_keyword_set(case, count=48):
    """The first keywords of keyword_set only, with a plain rule each, so a reload is short."""
    texts = keyword_set(case)
    case.keywords = {kid: case.keywords[kid] for kid in range(count)}
    for rid in range(count):
        add_rule(case, rid, [rid], length=32)
    return {kid: texts[kid] for kid in range(count)}


def story_frame(case, texts, feed, length=None):
    rng = case.rng
    seq, sid = case.next_story(feed)
    length = length or rng.randint(20, 200)
    words = [texts[rng.randrange(len(texts))] for _ in range(rng.choice([0, 1, 1, 2, 3]))]
    while sum(len(w) + 1 for w in words) < length:
        words.append("".join(rng.choice(LETTERS + "  ") for _ in range(rng.randint(2, 9))))
    rng.shuffle(words)
    text = " ".join(words).encode()[:length]
    return frame(message(feed, rng.randrange(63), seq, sid, text), GROUPS[feed])


def line_traffic(case, texts, segment, start, until, starts=(0, 0)):
    """Stories back to back at line rate on both lines from `start` until `until`."""
    case.next_free = [start + starts[0], start + starts[1]]
    for line in (0, 1):
        while case.next_free[line] < until:
            case.add(line, story_frame(case, texts, 2 * line), segment=segment)


def case_rx_ready():
    case = Case("uc2_rx_ready", 101, "Both lines at line rate with MACs that see tready a cycle late, and line "
                "resets at random cycles inside frames and between them.")
    standard_filters(case)
    texts = small_keyword_set(case)
    case.extra.append("mac late")
    case.extra.append("counter_reads 300")
    rng = case.rng
    resets = 6
    for segment in range(resets + 1):
        line_traffic(case, texts, segment, 0, 2500, starts=(0, rng.randint(0, 7)))
        if segment == resets:
            break
        length = rng.randint(1, 40)
        if segment % 2 == 0:
            # inside a frame of line 0, at a random beat
            frames = [(start, raw) for seg, start, raw in case.lines[0] if seg == segment and start > 1500]
            start, raw = rng.choice(frames[:-2])
            at = start + rng.randint(1, max(1, (len(raw) - 4) // 8 - 1))
        else:
            # both lines between frames: line 0 starts a frame in the cycle the reset is asserted,
            # line 1 in the first cycle after it
            at = max(case.next_free) + rng.randint(0, 5)
            case.add(0, story_frame(case, texts, 0), start=at, segment=segment)
            case.add(1, story_frame(case, texts, 2), start=at + length + 2, segment=segment)
        case.extra.append("reset line %d %d %d" % (segment, at, length))
        # every line keeps a whole frame after the reset, whose tlast ends the discard
        for line in (0, 1):
            for _ in range(2):
                case.add(line, story_frame(case, texts, 2 * line), segment=segment)
    case.extra.append("drain 3000")
    return case


def case_counter_carry():
    case = Case("uc2_counter_carry", 102, "RX_FRAMES0 deposited near its carry and counted across it by runt bursts, "
                "read through BAR0 before, during and after.")
    standard_filters(case)
    texts = small_keyword_set(case)
    line_traffic(case, texts, 0, 0, 1500)
    trials = 32
    first = 2500
    period = 1000
    runt = frame(b"\x00" * 40, GROUPS[0])[:8]
    for k in range(trials):
        at = first + k * period
        # a runt a cycle, so the count moves every cycle across the carry
        burst = at + 150 + k
        for i in range(40):
            case.add(0, runt, start=burst + i, bad_fcs=i % 4 == 3)
        # a story between bursts, so line 0 is never idle for half the stamp range
        case.add(0, story_frame(case, texts, 0), start=at + 400)
        case.extra.append("deposit 0 0 %d ffffffec 100 260" % at)
    # line 1 carries stories throughout
    case.next_free[1] = 1500
    while case.next_free[1] < first + trials * period:
        case.add(1, story_frame(case, texts, 2), gap=case.rng.randint(0, 200))
    line_traffic(case, texts, 0, first + trials * period, first + trials * period + 1000)
    case.extra.append("drain 3000")
    return case


def case_line_idle():
    case = Case("uc2_line_idle", 104, "Line 0 idle for 32,800 cycles, more than half the range of the line cycle "
                "counter, while line 1 carries stories, then stories on line 0 again.")
    standard_filters(case)
    texts = small_keyword_set(case)
    line_traffic(case, texts, 0, 0, 1500)
    last = case.lines[0][-1][1]
    case.next_free[1] = 1500
    while case.next_free[1] < last + 32800:
        case.add(1, story_frame(case, texts, 2), gap=case.rng.randint(0, 200))
    line_traffic(case, texts, 0, last + 32800, last + 34000)
    case.extra.append("drain 3000")
    return case


def case_reset_values():
    case = Case("rst_values", 103, "Every register read after power-up and after a line reset and a host reset "
                "alone, with other values written before each.")
    standard_filters(case)
    texts = small_keyword_set(case)
    case.extra.append("reset_values 1500")
    # little traffic and long quiet, so the harness has read every event record before each reset
    line_traffic(case, texts, 0, 0, 400)
    at = max(case.next_free) + 6000
    # a frame of line 0 that the reset cuts
    case.add(0, story_frame(case, texts, 0, length=150), start=at - 5)
    case.extra.append("reset line 0 %d 30" % at)
    line_traffic(case, texts, 1, 0, 400)
    at = max(case.next_free) + 6000
    case.extra.append("reset host 1 %d 40" % at)
    # the end waits for the reads after the host reset
    case.extra.append("drain 6000")
    return case


# VERDICTS, STORY AGE, TEMPLATE CLEAR AND DROP COUNTERS

HEADER_BEAT = (14 + 20 + 8 + 31) // 8      # beat of message byte 31 without tag or IP options


def header_beat_rules(case):
    """Keyword 0 "zq" and rules 0 and 1 on it, re-arming, with 8-byte templates that patch the
    trigger time alone."""
    add_keyword(case, 0, "zq")
    for rid in (0, 1):
        add_rule(case, rid, [0], length=8)
        case.templates[rid].update(story_id=-1, order_id=-1)


def header_beat_frame(feed, seq, sid, text=b"zq a"):
    """A 78-byte message whose header ends in the frame's last beat, with "zq" in that beat."""
    data = frame(message(feed, 5, seq, sid, text), GROUPS[feed])
    if text == b"zq a":
        assert len(data) == 78 and (len(data) - 1) // 8 == HEADER_BEAT
    return data


def case_fcs_header_beat():
    case = Case("uc1_fcs_header_beat", 111, "Bad FCS verdicts that reach the order unit in the start cycle of "
                "their story, each copy recovered by a gap fill from the other line.")
    standard_filters(case)
    header_beat_rules(case)
    flush_frames(case)
    at = 300
    copies = 0
    # line 0 alone, line 1 alone, both lines in one cycle with two feeds, and a frame that ends a
    # beat after its header
    for lines, text in (((0,), b"zq a"), ((1,), b"zq a"), ((0, 1), b"zq a"), ((0,), b"zq abcd")):
        bad = []
        for line in lines:
            feed = line if len(lines) == 1 else 2 + line
            seq, sid = case.next_story(feed)
            data = header_beat_frame(feed, seq, sid, text)
            case.add(line, data, start=at, bad_fcs=True)
            bad.append((line, data))
        for line, data in bad:
            case.add(1 - line, data, start=at + (len(data) + 7) // 8 + 40)
        copies += len(bad)
        at += 400
    # each bad copy has both orders retracted at its fire, each gap fill sends both
    expect(case, "counter", 13, copies)            # REVERT
    expect(case, "counter", 16, 2 * copies)        # FIRES
    expect(case, "counter", 17, 2 * copies)        # ORDERS
    expect(case, "counter", 24, 2 * copies)        # RETRACTED
    case.extra.append("drain 3000")
    return case


def case_free_copy(name, seed, tables):
    """Stories with a good FCS whose verdict reaches the order unit in their start cycle. After the
    first, on a quiet line, a commit that flips the template (or rule) version and one table write
    into the copy the story used, with a commit behind it. The second story's copy is flipped to
    the shadow just after its header, and the write into it is issued at once, so it must wait
    until the copy is free."""
    case = Case(name, seed, "Writes into the %s copy a story used, 3,000 quiet cycles after the story's "
                            "verdict and right after its header, each with a commit behind it."
                % ("template" if tables == "template" else "rule"))
    standard_filters(case)
    header_beat_rules(case)
    flush_frames(case)
    bits = 1 if tables == "template" else 2
    versions = []
    if tables == "template":
        # the trigger time patched or not, so a descriptor is the only word that changes
        for trigger in (-1, 0):
            versions.append(template_line("load_template %d", 0, dict(case.templates[0], trigger=trigger)))
    else:
        # rule 1 takes template 0 and then template 1 again, which changes its word 0 alone
        for template in (0, 1):
            versions.append(rule_line("load_rule %d", 1, dict(case.rules[1], template=template)))

    seq, first = case.next_story(0)
    case.add(0, header_beat_frame(0, seq, first), start=300)
    at = 300 + 3000
    case.extra.append("load 1 0 %d" % at)
    case.extra.append("commit 1 0 %d %x" % (at, bits))
    case.extra.append("load 2 0 %d" % (at + 500))
    case.extra.append(versions[0] % 2)
    case.extra.append("commit 2 0 %d %x" % (at + 500, bits))
    expect(case, "commit_within", 1, 300)
    expect(case, "commit_within", 2, 300)

    # A commit line's cycle is applied about 21 cycles later over BAR0, so commit 3 lands a few
    # cycles after the header of the second story (decided in cycle start + HEADER_BEAT + 2).
    start = at + 3000
    seq, second = case.next_story(0)
    case.add(0, header_beat_frame(0, seq, second), start=start)
    aim = start + HEADER_BEAT - 12
    case.extra.append("load 3 0 %d" % (aim - 400))
    case.extra.append("commit 3 0 %d %x" % (aim, bits))
    case.extra.append("load 4 0 %d" % aim)
    case.extra.append(versions[1] % 4)
    case.extra.append("commit 4 0 %d %x" % (aim, bits))
    # the template copy is in use until 127 cycles after the verdict, the rule bank until the
    # story's last release (T + 73, 70 cycles after the verdict) has been evaluated
    expect(case, "commit_after_verdict", 4, second, 127 if tables == "template" else 70, 300)
    expect(case, "counter", 17, 4)                 # ORDERS
    case.extra.append("drain 6000")
    return case


def case_story_age():
    case = Case("uc1_story_age", 112, "Headlines late in long frames of line 0 while 15 to 95 newer stories win on "
                "line 1, and a bad FCS verdict after 16 newer stories.")
    standard_filters(case)
    add_keyword(case, 0, "zq")
    add_rule(case, 0, [0], length=32)
    flush_frames(case)
    at = 300
    for newer, length in ((15, 1500), (16, 1500), (95, 9000)):
        seq, sid = case.next_story(0)
        offset = length - 100                      # message offset of the headline
        data = frame(message(0, 5, seq, sid, b"zq", before=offset - 32, after=length - 42 - offset - 2), GROUPS[0])
        assert len(data) == length
        case.add(0, data, start=at)
        expect(case, "order", sid)
        # stories of feed 2 back to back on line 1 from the cycle after line 0's header beat, all
        # decided before the headline, each ending a beat after its header
        story_beats = (len(header_beat_frame(2, 0, 0, b"x news.")) + 7) // 8
        assert story_beats == HEADER_BEAT + 2 and 1 + newer * story_beats < (42 + offset) // 8
        for n in range(newer):
            seq, other = case.next_story(2)
            case.add(1, header_beat_frame(2, seq, other, b"x news."), start=at + 1 + n * story_beats)
        at += (length + 7) // 8 + 500
    # a bad FCS verdict of a line 0 story that fired early in its frame, after 16 newer stories
    # that fire on line 1, the last of them after the verdict: the verdict acts on its own story
    # alone, whose order is complete
    add_keyword(case, 1, "kx")
    add_rule(case, 1, [1], length=32)
    seq, sid = case.next_story(0)
    case.add(0, frame(message(0, 5, seq, sid, b"zq", after=1500 - 42 - 34), GROUPS[0]), start=at, bad_fcs=True)
    expect(case, "order", sid)
    story_beats = (len(header_beat_frame(2, 0, 0, b"kx news")) + 7) // 8
    for n in range(16):
        seq, other = case.next_story(2)
        case.add(1, header_beat_frame(2, seq, other, b"kx news"), start=at + 5 + n * story_beats)
        expect(case, "order", other)
    assert 5 + 15 * story_beats + HEADER_BEAT + 76 > 1500 // 8 + 3
    expect(case, "counter", 16, 3 + 17)            # FIRES
    expect(case, "counter", 25, 1)                 # UNRETRACTABLE
    expect(case, "counter", 24, 0)                 # RETRACTED
    expect(case, "late", 0)
    case.extra.append("drain 3000")
    return case


def case_template_clear():
    case = Case("rst_template_clear", 113, "Template 7 written by its descriptor alone after power-up and after a "
                "line reset, so each copy sends the zero data of a cleared template.")
    standard_filters(case)
    add_keyword(case, 0, "zq")
    add_rule(case, 0, [0], length=128)
    del case.templates[0]
    case.rules[0]["template"] = 7
    zero = dict(length=128, trigger=-1, story_id=-1, order_id=-1, data=bytes(128))
    case.templates[7] = zero
    flush_frames(case)

    def story(at, segment):
        # the frame ends a beat after its header
        seq, sid = case.next_story(0)
        case.add(0, frame(message(0, 5, seq, sid, b"zq news"), GROUPS[0]), start=at, segment=segment)

    # copy 1 after power-up, then data written into copy 0 and copy 1 in turn
    story(300, 0)
    for k, at in ((1, 1000), (2, 4000)):
        data = bytes(case.rng.getrandbits(8) | 1 for _ in range(128))
        case.extra.append("load %d 0 %d" % (k, at))
        case.extra.append(template_line("load_template %d" % k, 7, dict(zero, data=data)))
        case.extra.append("commit %d 0 %d 1" % (k, at))
        story(at + 2000, 0)
    case.extra.append("reset line 0 8000 40")
    # copy 1 and then copy 0 again with the descriptor alone
    for line in (0, 1):
        case.add(line, frame(b"\x00" * 40, 0x0A000001), start=0, segment=1)
    story(300, 1)
    case.extra.append("load 3 1 1000")
    case.extra.append(template_line("load_template 3", 7, zero))
    case.extra.append("commit 3 1 1000 1")
    story(3000, 1)
    case.extra.append("drain 3000")
    return case


def case_drop_counters():
    case = Case("uc1_drop_counters", 114, "Frames that fail a filter check and a header check, and runts with a "
                "check failed before their last beat, each alone on its line.")
    standard_filters(case)
    case.filters.append((2, 3, PORT + 2, GROUPS[3]))              # line 1 only
    add_keyword(case, 0, "zq")
    add_rule(case, 0, [0], length=32)
    flush_frames(case)
    at = [300]
    counts = [dict(filter=0, header=0, runt=0, frames=0) for _ in range(2)]

    def put(line, data, outcome):
        case.add(line, data, start=at[0])
        at[0] += 60
        counts[line]["frames"] += 1
        if outcome:
            counts[line][outcome] += 1

    for line in (0, 1):
        seq, sid = case.next_story(0)
        body = message(0, 5, seq, sid, b"zq news")
        # misses by group, port and line (an entry of the other line alone), each with a header
        # check failed
        misses = [dict(group=GROUPS[3] + 16), dict(group=GROUPS[0], port=PORT + 7)]
        misses.append(dict(group=GROUPS[3], port=PORT + 2) if line == 0 else dict(group=GROUPS[0], port=PORT + 1))
        for miss in misses:
            for fault in (dict(version=6), dict(flags=1), dict(frag=100), dict(ip_checksum=0x1234),
                          dict(udp_length=39)):
                put(line, frame(body, **miss, **fault), "filter")
            put(line, frame(message(0, 5, seq, sid, b"zq news", version=2), **miss), "filter")
            put(line, frame(body, proto=6, **miss), "filter")
        put(line, frame(body, GROUPS[0], version=6, proto=6), "filter")
        # runts whose failed fields are complete in beat 4 and whose last beat is later
        assert (14 + 20 - 1) // 8 == 4 and (34 + 5) // 8 == 4
        put(line, frame(body, GROUPS[0], ip_checksum=0x1234)[:60], "header")
        put(line, frame(body, GROUPS[0], udp_length=20)[:60], "header")
        put(line, frame(body, GROUPS[0], ip_checksum=0x1234, port=PORT + 7)[:60], "filter")
        put(line, frame(body, GROUPS[0], port=PORT + 7)[:45], "filter")
        put(line, frame(body, GROUPS[0], udp_length=20)[:41], "header")
        put(line, frame(message(0, 5, seq, sid, b"zq news", version=2), GROUPS[0])[:52], "header")
        # runts whose failed fields end in their last beat, or that end inside the UDP header
        put(line, frame(body, GROUPS[0], port=PORT + 7)[:38], "runt")
        put(line, frame(body, GROUPS[0], port=PORT + 7)[:41], "runt")
        put(line, frame(message(0, 5, seq, sid, b"zq news", version=2), GROUPS[0])[:47], "runt")
        # IHL below 5: a header drop unless the protocol fails
        put(line, frame(body, GROUPS[0], ihl=4), "header")
        put(line, frame(body, GROUPS[0], ihl=4, proto=6), "filter")
        # the story itself, after the drops
        put(line, frame(body, GROUPS[0]), None)
    for line in (0, 1):
        expect(case, "counter", 0 + line, counts[line]["frames"])     # RX_FRAMES
        expect(case, "counter", 2 + line, counts[line]["filter"])     # DROP_FILTER
        expect(case, "counter", 4 + line, counts[line]["header"])     # DROP_HEADER
        expect(case, "counter", 6 + line, counts[line]["runt"])       # DROP_RUNT
    expect(case, "counter", 16, 2)                                   # FIRES
    case.extra.append("drain 3000")
    return case


def main():
    parser = argparse.ArgumentParser(description="Writes the pcap and case files of the top-level tests.")
    parser.add_argument("cases", nargs="*", help="case names, all when empty")
    args = parser.parse_args()
    makers = {
        "uc1_directed": case_directed,
        "uc1_random": lambda: case_random("uc1_random", 21, 700, "Random headlines, both lines at line rate."),
        "uc1_random2": lambda: case_random("uc1_random2", 22, 700, "Random headlines, both lines at line rate."),
        "uc1_tready": lambda: case_random("uc1_tready", 23, 300, "Random headlines with ord_tready low at times.",
                                          tready="tready random 8 23"),
        "uc1_errors": case_errors,
        "uc1_line_reset": case_line_reset,
        "uc1_host_reset": case_host_reset,
        "uc1_replay": case_replay,
        "uc1_wrap": case_wrap,
        "uc1_trunc": case_trunc,
        "uc2_lines": case_uc2,
        "uc3_rules": case_uc3,
        "uc6_stamps": case_uc6,
        "rst_line_order": case_reset_line,
        "rst_host_traffic": case_reset_host,
        "uc3_kill_reg": case_uc3_kill_register,
        "uc6_exact": case_uc6_exact,
        "uc4_reload": case_uc4_reload,
        "uc4_image": case_uc4_image,
        "uc4_template": case_uc4_template,
        "uc4_map": case_uc4_map,
        "uc4_apply": case_uc4_apply,
        "uc4_apply_filter": case_uc4_apply_filter,
        "uc4_apply_settings": case_uc4_apply_settings,
        "uc5_image": lambda: case_uc4_image("uc5_image", 95, "tables events reorder split jitter 200"),
        "uc5_template": lambda: case_uc4_template("uc5_template", 87, "tables events reorder split jitter 200"),
        "uc2_rx_ready": case_rx_ready,
        "uc2_counter_carry": case_counter_carry,
        "rst_values": case_reset_values,
        "uc2_line_idle": case_line_idle,
        "uc1_fcs_header_beat": case_fcs_header_beat,
        "uc4_free_template": lambda: case_free_copy("uc4_free_template", 115, "template"),
        "uc4_free_rules": lambda: case_free_copy("uc4_free_rules", 116, "rules"),
        "uc1_story_age": case_story_age,
        "rst_template_clear": case_template_clear,
        "uc1_drop_counters": case_drop_counters,
    }
    for name in args.cases or makers:
        makers[name]().write()


if __name__ == "__main__":
    main()
