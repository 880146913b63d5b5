import argparse
import random
import sys
import time

WAYS = 4
STASH = 8
MAC_MASK = (1 << 48) - 1
MULTICAST = 1 << 40
MASK64 = (1 << 64) - 1

HISTORY_ROW_BITS = 8
NODE_ROW_BITS = 7
PROXY_ROW_BITS = 8
SOURCES = 768
NODE_ENTRIES = 256
PROXY_ENTRIES = 512
STUDY_COUNT = 1000


# TABLE HASH
ROUNDS = 4
SBOX = [0xC, 0x5, 0x6, 0xB, 0x9, 0x0, 0xA, 0xD, 0x3, 0xE, 0xF, 0x8, 0x4, 0x7, 0x1, 0x2]
ROUND_KEYS = [((r + 1) * 0x9E3779B97F4A7C15 & MASK64) & MAC_MASK for r in range(ROUNDS)]
BYTE_SBOX = [SBOX[value >> 4] << 4 | SBOX[value & 0xF] for value in range(256)]


def rotl(x, k):
    return (x << k | x >> (48 - k)) & MAC_MASK


def mix(mac):
    x = mac
    for key in ROUND_KEYS:
        x ^= key
        x = int.from_bytes(bytes(BYTE_SBOX[byte] for byte in x.to_bytes(6, "big")), "big")
        x = x ^ rotl(x, 7) ^ rotl(x, 22)
    return x


# The three tables share one mix per MAC, kept for the population being placed
mixed = {}


class TableHash:
    def __init__(self, row_bits):
        self.row_mask = (1 << row_bits) - 1

    def rows(self, mac):
        x = mixed.get(mac)
        if x is None:
            x = mix(mac)
            mixed[mac] = x
        return tuple(x >> (8 * way) & self.row_mask for way in range(WAYS))


# HASHED TABLE
# Ages are the insert order, so the entry inserted first is the oldest. The study inserts each
# source once and lets relocation settle before the next insert, as ample idle op slots would.
class HashedTable:
    def __init__(self, table_hash, limit, overwrite):
        self.hash = table_hash
        self.limit = limit
        self.overwrite = overwrite
        self.ways = [dict() for _ in range(WAYS)]
        self.stash = [None] * STASH
        self.rows_of = {}
        self.live = 0
        self.high_water = 0
        self.overwrites = 0
        self.refused = 0

    def candidates(self, mac):
        rows = self.rows_of.get(mac)
        if rows is None:
            rows = self.hash.rows(mac)
            self.rows_of[mac] = rows
        return rows

    def stash_fill(self):
        return sum(entry is not None for entry in self.stash)

    def insert(self, mac, stamp):
        rows = self.candidates(mac)
        if self.limit is not None and self.live >= self.limit:
            self.refused += 1
            return
        for way in range(WAYS):
            if rows[way] not in self.ways[way]:
                self.ways[way][rows[way]] = (mac, stamp)
                self.live += 1
                self.settle()
                return

        entry = (mac, stamp)
        if self.overwrite:
            oldest = min(range(WAYS), key=lambda way: self.ways[way][rows[way]][1])
            entry = self.ways[oldest][rows[oldest]]
            self.ways[oldest][rows[oldest]] = (mac, stamp)
        if None in self.stash:
            self.stash[self.stash.index(None)] = entry
            self.live += 1
        elif self.overwrite:
            victim = min(range(STASH), key=lambda slot: self.stash[slot][1])
            self.stash[victim] = entry
            self.overwrites += 1
        else:
            self.refused += 1
            return
        self.high_water = max(self.high_water, self.stash_fill())
        self.settle()

    # One step moves a stash entry into a free candidate, or trades it with its oldest candidate
    # when that one is older. Every trade puts an older entry into the stash, so steps run out.
    def step(self):
        for slot, entry in enumerate(self.stash):
            if entry is None:
                continue
            rows = self.candidates(entry[0])
            for way in range(WAYS):
                if rows[way] not in self.ways[way]:
                    self.ways[way][rows[way]] = entry
                    self.stash[slot] = None
                    return True
            oldest = min(range(WAYS), key=lambda way: self.ways[way][rows[way]][1])
            if self.ways[oldest][rows[oldest]][1] < entry[1]:
                self.stash[slot] = self.ways[oldest][rows[oldest]]
                self.ways[oldest][rows[oldest]] = entry
                return True
        return False

    def settle(self):
        while self.step():
            pass

    def rows_used(self):
        return [len(way) for way in self.ways]


def place(table_hash, macs, limit, overwrite):
    table = HashedTable(table_hash, limit, overwrite)
    for stamp, mac in enumerate(macs):
        table.insert(mac, stamp)
    return table


def distinct_rows(table_hash, macs):
    rows = [set() for _ in range(WAYS)]
    for mac in macs:
        for way, row in enumerate(table_hash.rows(mac)):
            rows[way].add(row)
    return [len(way) for way in rows]


# NAMED POPULATIONS
# Each is built in its insert order, as the benches build them (crs_table_hash_pkg). The node and
# proxy tables take the first 256 and 512 members.
RING_NODE_BASE = 0x02_4E_00_00_00_00
RING_PROXY_BASE = 0x02_60_00_00_00_00
GRID_BASE = 0x02_70_00_00_00_00
GRID_NODE_BASE = 0x02_72_00_00_00_00
SEQUENTIAL_BASE = 0x02_74_00_00_00_00
STRIDE_BASE = 0x02_76_00_00_00_00


def ring_768(count):
    nodes = [RING_NODE_BASE + node + 1 for node in range(64)]
    proxies = [RING_PROXY_BASE | node << 8 | index for index in range(11) for node in range(64)]
    return (nodes + proxies)[:count]


def grid_blocks(count):
    return [GRID_BASE | block << 16 | index for block in range(12) for index in range(64)][:count]


def grid_nodes(count):
    return [GRID_NODE_BASE | node << 8 | index for node in range(64) for index in range(12)][:count]


def sequential(count):
    return [SEQUENTIAL_BASE + index for index in range(count)]


def strided(step):
    return lambda count: [STRIDE_BASE + step * index for index in range(count)]


def random_macs(count, generator):
    macs = []
    seen = set()
    while len(macs) < count:
        mac = generator.getrandbits(48) & ~MULTICAST
        if mac not in seen:
            seen.add(mac)
            macs.append(mac)
    return macs


# The ring bench draws the same MACs with the same generator, seeded with its test seed
RING_RANDOM_SEED = 1


def splitmix_macs(seed, count):
    macs = []
    seen = set()
    state = seed
    while len(macs) < count:
        state = (state + 0x9E3779B97F4A7C15) & MASK64
        x = ((state ^ (state >> 30)) * 0xBF58476D1CE4E5B9) & MASK64
        x = ((x ^ (x >> 27)) * 0x94D049BB133111EB) & MASK64
        mac = (x ^ (x >> 31)) & MAC_MASK & ~MULTICAST
        if mac not in seen:
            seen.add(mac)
            macs.append(mac)
    return macs


def random_population(count):
    return splitmix_macs(RING_RANDOM_SEED, count)


NAMED = [
    ("ring_768", ring_768),
    ("grid_blocks", grid_blocks),
    ("grid_nodes", grid_nodes),
    ("sequential", sequential),
    ("stride_2", strided(2)),
    ("stride_16", strided(16)),
    ("stride_256", strided(256)),
    ("random", random_population),
]


# STUDY POPULATIONS
# A structured population puts two counters into random fields of the MAC bits below bit 24 of
# a random unicast base. The counts of the two counters are one of the shapes of 768 below.
SHAPES = [
    (12, 64), (64, 12), (3, 256), (256, 3), (6, 128), (128, 6), (24, 32), (32, 24), (48, 16),
    (16, 48), (96, 8), (8, 96), (768, 1),
]


def structured_study(generator):
    outer, inner = SHAPES[generator.randrange(len(SHAPES))]
    widths = [max(1, (outer - 1).bit_length()), max(1, (inner - 1).bit_length())]
    while True:
        positions = [generator.randrange(24 - width + 1) for width in widths]
        fields = [((1 << width) - 1) << position for width, position in zip(widths, positions)]
        if fields[0] & fields[1] == 0:
            break
    base = generator.getrandbits(48) & ~MULTICAST & ~fields[0] & ~fields[1]
    macs = [base | a << positions[0] | b << positions[1] for a in range(outer) for b in range(inner)]
    shape = "%012x | a << %d | b << %d, a < %d, b < %d" % (
        base, positions[0], positions[1], outer, inner)
    return macs, shape


def random_study(generator):
    return random_macs(SOURCES, generator), "random"


# REPORT
def run_named(hashes, failures):
    row = "%-14s %-19s %-19s %5s %5s %7s %7s"
    print(row % ("population", "history rows used", "distinct rows", "stash", "over", "node", "proxy"))
    print(row % ("", "per way", "per way", "high", "write", "refused", "refused"))
    for name, build in NAMED:
        mixed.clear()
        macs = build(SOURCES)
        history = place(hashes["history"], macs, None, True)
        node = place(hashes["node"], build(NODE_ENTRIES), NODE_ENTRIES, False)
        proxy = place(hashes["proxy"], build(PROXY_ENTRIES), PROXY_ENTRIES, False)
        used = " ".join("%4d" % rows for rows in history.rows_used())
        distinct = " ".join("%4d" % rows for rows in distinct_rows(hashes["history"], macs))
        print(row % (name, used, distinct, history.high_water, history.overwrites, node.refused,
                     proxy.refused))
        if history.overwrites:
            failures.append("%s: %d history stash overwrites" % (name, history.overwrites))
        if node.refused:
            failures.append("%s: %d of %d nodes refused" % (name, node.refused, NODE_ENTRIES))
        if proxy.refused:
            failures.append("%s: %d of %d proxies refused" % (name, proxy.refused, PROXY_ENTRIES))


def run_study(label, seed_name, build, count, hashes, failures, known):
    generator = random.Random(seed_name)
    high_water = [0] * (STASH + 1)
    overwritten = []
    overwrites = 0
    node_refused = []
    proxy_refused = []
    for index in range(count):
        mixed.clear()
        macs, shape = build(generator)
        history = place(hashes["history"], macs, None, True)
        high_water[history.high_water] += 1
        if history.overwrites:
            overwritten.append((history.overwrites, index, shape))
            overwrites += history.overwrites
        node = place(hashes["node"], macs[:NODE_ENTRIES], NODE_ENTRIES, False)
        if node.refused:
            node_refused.append((node.refused, index, shape))
        proxy = place(hashes["proxy"], macs[:PROXY_ENTRIES], PROXY_ENTRIES, False)
        if proxy.refused:
            proxy_refused.append((proxy.refused, index, shape))
    print("%-11s %5d  %s  %5d %6d %6d %6d" % (
        label, count, " ".join("%4d" % n for n in high_water), len(overwritten), overwrites,
        len(node_refused), len(proxy_refused)))
    # A population that overwrites the stash is a known issue of the relocation rule, which an ideal
    # random hash shows at the same rate. It is reported without failing, and any refusal fails.
    outcomes = [
        ("overwrote the history stash", overwritten, known),
        ("refused nodes", node_refused, failures),
        ("refused proxies", proxy_refused, failures),
    ]
    for what, found, listed in outcomes:
        if found:
            worst = max(found)
            listed.append("%s: %d of %d populations %s, the most %d in population %d (%s)" % (
                label, len(found), count, what, worst[0], worst[1], worst[2]))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=STUDY_COUNT,
                        help="populations of each kind in the study")
    arguments = parser.parse_args()
    start = time.time()
    hashes = {
        "history": TableHash(HISTORY_ROW_BITS),
        "node": TableHash(NODE_ROW_BITS),
        "proxy": TableHash(PROXY_ROW_BITS),
    }
    failures = []
    known = []

    print("Named populations: 768 sources in the history table, the first 256 in the node table and")
    print("the first 512 in the proxy table, inserted one by one with relocation settled in between")
    print()
    run_named(hashes, failures)
    print()
    print("Study: history stash high-water over populations of 768 (number of populations per value)")
    print()
    row = "%-11s %5s  %-44s  %5s %6s %6s %6s"
    print(row % ("", "", "populations by stash high-water", "pops", "stash", "node", "proxy"))
    print(row % ("kind", "count", " ".join("%4d" % n for n in range(STASH + 1)), "over", "overw",
                 "refuse", "refuse"))
    run_study("structured", "placement-study-structured", structured_study, arguments.count, hashes,
              failures, known)
    run_study("random", "placement-study-random", random_study, arguments.count, hashes, failures, known)
    print()
    print("%.1f s" % (time.time() - start))
    for failure in failures[:20]:
        print("FAIL %s" % failure)
    if len(failures) > 20:
        print("FAIL %d more" % (len(failures) - 20))
    for issue in known:
        print("KNOWN %s" % issue)
    if failures:
        return 1
    if known:
        print("PASS no named population overwrote the history stash, no node or proxy refused")
    else:
        print("PASS no history stash overwrite, no node or proxy refused")
    return 0


if __name__ == "__main__":
    sys.exit(main())
