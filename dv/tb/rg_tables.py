"""Risk gate table entries, key placement and the indirect table access over APB."""

import collections

from model.amb_rg_model import (
    REG_ID, REG_VERSION, REG_CTRL, REG_STATUS, REG_KILL_CLEAR, REG_MAX_FRAME,
    REG_DEFAULT_ACTION, REG_IRQ_MASK, REG_HASH_SEED0, REG_HASH_SEED1, REG_CYCLE_LO,
    REG_CYCLE_HI, REG_DELAY, REG_TBL_CMD, REG_TBL_INDEX, REG_TBL_STATUS, REG_LOG_STATUS,
    REG_LOG_POP, REG_LOG_HEAD0, REG_LOG_HEAD1, REG_LOG_SEQ, REG_LOG_TS_LO, REG_LOG_TS_HI,
    REG_TBL_DATA0, REG_CNT_BASE,
)

MASK32 = 0xFFFFFFFF
MASK48 = (1 << 48) - 1
MASK64 = (1 << 64) - 1

CTRL_KILL = 1 << 0
CTRL_CNT_CLEAR = 1 << 1
STATUS_INIT_DONE = 1 << 0
STATUS_KILL_ACTIVE = 1 << 1
STATUS_KILL_PIN = 1 << 2
STATUS_IRQ = 1 << 3
TBL_CMD_WRITE = 1 << 8
TBL_STATUS_BUSY = 1 << 0

# Counters in index order, at REG_CNT_BASE + 4 * index
REASON_NAMES = (
    "PREAMBLE", "INIT", "MAX_FRAME", "RUNT", "HEADER", "IP_CSUM", "TRUNCATED", "DEFAULT",
    "SYN_PAYLOAD", "SEQUENCE", "FRAMING", "CAP", "BLOCK", "UNKNOWN_TYPE", "KILL", "DESC",
    "NO_INSTR", "RESTRICTED", "SIDE", "QTY", "COLLAR", "NOTIONAL", "OPEN", "POSITION",
    "RATE", "LATE",
)
REASON = {name: code for code, name in enumerate(REASON_NAMES, start=1)}
COUNTERS = (
    "RX_FRAMES", "RX_OK", "RX_PREAMBLE_ERR", "RX_ABORT", "RX_RUNT", "RX_OVERSIZE",
    "RX_FCS_ERR", "RX_INIT_DROP", "FRAMES_PASSED", "FRAMES_REJECTED",
    "FRAMES_DEFAULT_PASS", "FRAMES_ARP", "TCP_RETRANS", "TX_POISONED", "LATE_VERDICT",
    "RELEASE_UNDERFLOW", "LOG_OVERFLOW", "MSG_NEW", "MSG_REPLACE", "MSG_CANCEL",
    "MSG_PASS", "MSG_BLOCK", "MSG_UNKNOWN", "MSG_CHECK_PASS", "MSG_CHECK_FAIL",
) + tuple("REJ_" + name for name in REASON_NAMES)
COUNTER_INDEX = {name: index for index, name in enumerate(COUNTERS)}


def counter_addr(name):
    return REG_CNT_BASE + 4 * COUNTER_INDEX[name]


# Tables
SESSION, DESC, LIMIT, KEY0, KEY1, EXPOSURE, RELEASE, FILL, TCP_SEQ = range(9)
TABLE_NAMES = ("SESSION", "DESC", "LIMIT", "KEY0", "KEY1", "EXPOSURE", "RELEASE", "FILL",
               "TCP_SEQ")
TABLE_ENTRIES = {SESSION: 32, DESC: 512, LIMIT: 4096, KEY0: 4096, KEY1: 4096,
                 EXPOSURE: 4096, RELEASE: 4096, FILL: 4096, TCP_SEQ: 32}
ENTRY_BITS = {SESSION: 208, DESC: 96, LIMIT: 512, KEY0: 128, KEY1: 128, EXPOSURE: 192,
              RELEASE: 64, FILL: 64, TCP_SEQ: 64}
ENTRY_WORDS = {table: (width + 31) // 32 for table, width in ENTRY_BITS.items()}
WRITE_ONLY = (RELEASE, FILL)
STAGING_WORDS = 16

ERR_NONE = 0
ERR_TABLE = 1
ERR_INDEX = 2
ERR_REFUSED = 3
ERR_ENTRY = 4

# Message classes, side modes and role fields
NEW, REPLACE, CANCEL, PASS, BLOCK = range(5)
SIDE_FIELD, SIDE_BUY, SIDE_SELL, SIDE_NEVER = range(4)
ROLE_INSTR, ROLE_SIDE, ROLE_PRICE, ROLE_QTY = range(4)
ROLE_NAMES = ("instr", "side", "price", "qty")
BUY, SELL = 0, 1

SESSIONS = 32
DESC_PER_SESSION = 16
INSTRUMENTS = 4096
KEY_BUCKETS = 1024
KEY_WAYS = 4


def put(entry, lsb, width, value):
    """Place value (two's complement when negative) in bits lsb + width - 1 : lsb."""
    return entry | ((value & ((1 << width) - 1)) << lsb)


def get(entry, lsb, width):
    return (entry >> lsb) & ((1 << width) - 1)


def get_signed(entry, lsb, width):
    value = get(entry, lsb, width)
    return value - (1 << width) if value >> (width - 1) else value


def entry_words(entry, words=STAGING_WORDS):
    """Staging words of an entry, TBL_DATA0 first."""
    return [(entry >> (32 * w)) & MASK32 for w in range(words)]


def words_entry(words):
    return sum((word & MASK32) << (32 * w) for w, word in enumerate(words))


# SESSION
def session_entry(dst_addr, dst_port, src_port=0, enable=True, tcp=False, any_src_port=False,
                  unknown_pass=False, key_space=0, multiplier=1, first_offset=0,
                  len_offset=0, len_w2=False, len_le=False, type_offset=1, type_w2=False,
                  type_le=False, len_adjust=0, buy_code=0, sell_code=0, rate_refill=0,
                  rate_burst=0):
    """A SESSION entry. dst_addr is an int (0x0A000001) or a dotted string."""
    if isinstance(dst_addr, str):
        dst_addr = int.from_bytes(bytes(int(part) for part in dst_addr.split(".")), "big")
    e = put(0, 0, 32, dst_addr)
    e = put(e, 32, 16, dst_port)
    e = put(e, 48, 16, src_port)
    e = put(e, 64, 1, int(enable))
    e = put(e, 65, 1, int(tcp))
    e = put(e, 66, 1, int(any_src_port))
    e = put(e, 67, 1, int(unknown_pass))
    e = put(e, 72, 8, key_space)
    e = put(e, 80, 16, multiplier)
    e = put(e, 96, 9, first_offset)
    e = put(e, 112, 3, len_offset)
    e = put(e, 115, 1, int(len_w2))
    e = put(e, 116, 1, int(len_le))
    e = put(e, 120, 3, type_offset)
    e = put(e, 123, 1, int(type_w2))
    e = put(e, 124, 1, int(type_le))
    e = put(e, 128, 10, len_adjust)
    e = put(e, 144, 16, buy_code)
    e = put(e, 160, 16, sell_code)
    e = put(e, 176, 16, rate_refill)
    return put(e, 192, 16, rate_burst)


def session_fields(entry):
    return {
        "dst_addr": get(entry, 0, 32), "dst_port": get(entry, 32, 16),
        "src_port": get(entry, 48, 16), "enable": get(entry, 64, 1),
        "tcp": get(entry, 65, 1), "any_src_port": get(entry, 66, 1),
        "unknown_pass": get(entry, 67, 1), "key_space": get(entry, 72, 8),
        "multiplier": get(entry, 80, 16), "first_offset": get(entry, 96, 9),
        "len_offset": get(entry, 112, 3), "len_w2": get(entry, 115, 1),
        "len_le": get(entry, 116, 1), "type_offset": get(entry, 120, 3),
        "type_w2": get(entry, 123, 1), "type_le": get(entry, 124, 1),
        "len_adjust": get_signed(entry, 128, 10), "buy_code": get(entry, 144, 16),
        "sell_code": get(entry, 160, 16), "rate_refill": get(entry, 176, 16),
        "rate_burst": get(entry, 192, 16),
    }


# DESC
RoleField = collections.namedtuple("RoleField", "offset width le signed enable",
                                   defaults=(False, False, True))
RoleField.__doc__ = "One role field of a descriptor: byte offset 0 to 511, width 1 to 8."


def desc_index(session, descriptor):
    return session * DESC_PER_SESSION + descriptor


def desc_entry(type_code, cls=NEW, side_mode=SIDE_FIELD, instr=None, side=None, price=None,
               qty=None, valid=True):
    """A DESC entry. Role fields are RoleField tuples, None leaves the field disabled."""
    e = put(0, 0, 16, type_code)
    e = put(e, 16, 1, int(valid))
    e = put(e, 17, 3, cls)
    e = put(e, 20, 2, side_mode)
    for f, role in enumerate((instr, side, price, qty)):
        if role is None:
            continue
        assert 0 <= role.offset <= 511 and 1 <= role.width <= 8, role
        raw = put(0, 0, 9, role.offset)
        raw = put(raw, 9, 3, role.width - 1)
        raw = put(raw, 12, 1, int(role.le))
        raw = put(raw, 13, 1, int(role.signed))
        raw = put(raw, 14, 1, int(role.enable))
        e = put(e, 32 + 16 * f, 16, raw)
    return e


def desc_fields(entry):
    fields = {"type_code": get(entry, 0, 16), "valid": get(entry, 16, 1),
              "cls": get(entry, 17, 3), "side_mode": get(entry, 20, 2)}
    for f, name in enumerate(ROLE_NAMES):
        raw = get(entry, 32 + 16 * f, 16)
        fields[name] = RoleField(get(raw, 0, 9), get(raw, 9, 3) + 1, bool(get(raw, 12, 1)),
                                 bool(get(raw, 13, 1)), bool(get(raw, 14, 1)))
    return fields


# LIMIT
def limit_entry(enable=True, ref_valid=True, max_qty=MASK32, ref_price=0, buy_band=MASK64,
                sell_band=MASK64, max_notional=MASK64, max_open_buy=MASK48,
                max_open_sell=MASK48, max_long=MASK48, max_short=MASK48):
    """A LIMIT entry. The defaults trade freely, so a test sets only the limit it probes."""
    e = put(0, 0, 1, int(enable))
    e = put(e, 1, 1, int(ref_valid))
    e = put(e, 32, 32, max_qty)
    e = put(e, 64, 64, ref_price)
    e = put(e, 128, 64, buy_band)
    e = put(e, 192, 64, sell_band)
    e = put(e, 256, 64, max_notional)
    e = put(e, 320, 48, max_open_buy)
    e = put(e, 368, 48, max_open_sell)
    e = put(e, 416, 48, max_long)
    return put(e, 464, 48, max_short)


def limit_fields(entry):
    return {
        "enable": get(entry, 0, 1), "ref_valid": get(entry, 1, 1),
        "max_qty": get(entry, 32, 32), "ref_price": get_signed(entry, 64, 64),
        "buy_band": get(entry, 128, 64), "sell_band": get(entry, 192, 64),
        "max_notional": get(entry, 256, 64), "max_open_buy": get(entry, 320, 48),
        "max_open_sell": get(entry, 368, 48), "max_long": get(entry, 416, 48),
        "max_short": get(entry, 464, 48),
    }


# KEY0 and KEY1
def key_entry(value, space, index, valid=True):
    e = put(0, 0, 64, value)
    e = put(e, 64, 8, space)
    e = put(e, 96, 12, index)
    return put(e, 127, 1, int(valid))


def key_fields(entry):
    return {"value": get(entry, 0, 64), "space": get(entry, 64, 8),
            "index": get(entry, 96, 12), "valid": get(entry, 127, 1)}


def key_slot(bucket, way):
    return bucket * KEY_WAYS + way


# EXPOSURE, RELEASE, FILL
def exposure_entry(open_buy=0, open_sell=0, position=0):
    e = put(0, 0, 48, open_buy)
    e = put(e, 64, 48, open_sell)
    return put(e, 128, 48, position)


def exposure_fields(entry):
    return {"open_buy": get(entry, 0, 48), "open_sell": get(entry, 64, 48),
            "position": get_signed(entry, 128, 48)}


def command_entry(side, qty):
    """A RELEASE or FILL entry, side BUY (0) or SELL (1)."""
    return put(put(0, 0, 1, side), 32, 32, qty)


# TCP_SEQ
def tcp_seq_entry(expected, valid=True):
    return put(put(0, 0, 32, expected), 32, 1, int(valid))


def tcp_seq_fields(entry):
    return {"expected": get(entry, 0, 32), "valid": get(entry, 32, 1)}


# Key hash, written from the Amber-T2T hash definition
_HASH_ROWS = {}


def hash_rows(table, seed):
    """The 72 ten-bit rows of key table 0 or 1 for one seed."""
    cached = _HASH_ROWS.get((table, seed))
    if cached is not None:
        return cached
    rows = []
    p = 0x2B7 if table == 0 else 0x1C9
    for i in range(72):
        q = 0
        for j in range(10):
            q |= ((seed >> ((i + 3 * j) % 32)) & 1) << j
        rows.append(p ^ q)
        p = ((p << 1) & 0x3FF) | (((p >> 9) ^ (p >> 6)) & 1)
    _HASH_ROWS[(table, seed)] = tuple(rows)
    return _HASH_ROWS[(table, seed)]


def key72(value, space):
    return ((space & 0xFF) << 64) | (value & MASK64)


def hash_bucket(table, seed, key):
    """Bucket of a 72-bit key in key table 0 or 1."""
    rows = hash_rows(table, seed)
    h = 0
    for i in range(72):
        if (key >> i) & 1:
            h ^= rows[i]
    return h


class KeyPlacer:
    """Host-side shadow of both key tables, placing keys by cuckoo moves.

    Each method returns the slot writes to issue in order, as (table, slot index, entry)
    with table KEY0 or KEY1. A move writes the key's new slot before it clears the old one,
    so a lookup in between finds the key in one slot or both with the same index.
    """

    def __init__(self, seed0=0, seed1=0, max_moves=64):
        self.seeds = (seed0, seed1)
        self.max_moves = max_moves
        self.slots = {}
        self.where = {}

    def buckets(self, key):
        return [hash_bucket(t, self.seeds[t], key) for t in (0, 1)]

    def _free_way(self, t, bucket):
        for way in range(KEY_WAYS):
            if (t, key_slot(bucket, way)) not in self.slots:
                return way
        return None

    def _write(self, t, slot, key, index):
        self.slots[(t, slot)] = (key, index)
        self.where[key] = (t, slot)
        return (KEY0 + t, slot, key_entry(key & MASK64, key >> 64, index))

    def _clear(self, t, slot):
        del self.slots[(t, slot)]
        return (KEY0 + t, slot, 0)

    def find(self, value, space):
        place = self.where.get(key72(value, space))
        return None if place is None else self.slots[place][1]

    def insert(self, value, space, index):
        """Writes that place the key with this instrument index (or re-point it)."""
        key = key72(value, space)
        if key in self.where:
            t, slot = self.where[key]
            return [self._write(t, slot, key, index)]
        for t, bucket in enumerate(self.buckets(key)):
            way = self._free_way(t, bucket)
            if way is not None:
                return [self._write(t, key_slot(bucket, way), key, index)]
        path = self._find_path(key)
        if path is None:
            raise RuntimeError("no cuckoo path for key 0x%x" % key)
        writes = []
        # Move the last resident on the path first. Each vacated slot is overwritten by the
        # next move, so a moved key is briefly in two slots with the same index.
        for (t, slot), (dest_t, dest_slot) in reversed(path):
            moved, moved_index = self.slots[(t, slot)]
            writes.append(self._write(dest_t, dest_slot, moved, moved_index))
        t, slot = path[0][0]
        writes.append(self._write(t, slot, key, index))
        return writes

    def _find_path(self, key):
        """Breadth-first search for a chain of moves ending in a free slot."""
        start = [(t, key_slot(b, way)) for t, b in enumerate(self.buckets(key))
                 for way in range(KEY_WAYS)]
        queue = collections.deque((slot, []) for slot in start)
        seen = set(start)
        while queue:
            (t, slot), path = queue.popleft()
            if len(path) >= self.max_moves:
                continue
            resident, _ = self.slots[(t, slot)]
            other = 1 - t
            bucket = hash_bucket(other, self.seeds[other], resident)
            way = self._free_way(other, bucket)
            step = ((t, slot), (other, key_slot(bucket, way) if way is not None else None))
            if way is not None:
                return path + [step]
            for way in range(KEY_WAYS):
                nxt = (other, key_slot(bucket, way))
                if nxt not in seen:
                    seen.add(nxt)
                    queue.append((nxt, path + [((t, slot), nxt)]))
        return None

    def remove(self, value, space):
        key = key72(value, space)
        t, slot = self.where.pop(key)
        return [self._clear(t, slot)]


# Indirect table access
class TableError(AssertionError):
    pass


class TableAccess:
    """Table commands through TBL_DATA, TBL_INDEX, TBL_CMD and TBL_STATUS.

    bus is any object with coroutines write(addr, value) returning pslverr and
    read(addr) returning (value, pslverr). When it also has table_done(status), that is
    called once per command with the TBL_STATUS value that ended it and may return the
    ERR it expects (None when it has no opinion).
    """

    def __init__(self, bus, poll_limit=20000):
        self.bus = bus
        self.poll_limit = poll_limit
        self.staging = [None] * STAGING_WORDS
        self.index = None
        self.polls = 0

    async def _write(self, addr, value):
        err = await self.bus.write(addr, value)
        if err:
            raise TableError("write 0x%03x = 0x%08x got pslverr" % (addr, value))

    async def stage(self, entry, words):
        """Fill staging words 0 to words - 1, skipping those that already hold the value."""
        for w in range(words):
            word = (entry >> (32 * w)) & MASK32
            if self.staging[w] != word:
                await self._write(REG_TBL_DATA0 + 4 * w, word)
                self.staging[w] = word

    async def set_index(self, index):
        if self.index != index:
            await self._write(REG_TBL_INDEX, index)
            self.index = index

    async def wait_done(self):
        """Poll TBL_STATUS until BUSY clears and return ERR."""
        for _ in range(self.poll_limit):
            status, err = await self.bus.read(REG_TBL_STATUS)
            self.polls += 1
            if err:
                raise TableError("TBL_STATUS read got pslverr")
            if not status & TBL_STATUS_BUSY:
                code = (status >> 1) & 7
                hook = getattr(self.bus, "table_done", None)
                if hook is not None:
                    want = hook(status)
                    if want is not None and want != code:
                        raise TableError("TBL_STATUS.ERR %d, expected %d" % (code, want))
                return code
        raise TableError("table command still busy after %d polls" % self.poll_limit)

    async def command(self, table, index, write):
        """Start one command and return its ERR once BUSY clears."""
        await self.set_index(index)
        await self._write(REG_TBL_CMD, (table & 0xF) | (TBL_CMD_WRITE if write else 0))
        return await self.wait_done()

    async def write_entry(self, table, index, entry, expect_err=ERR_NONE):
        words = ENTRY_WORDS.get(table, STAGING_WORDS)
        await self.stage(entry, words)
        err = await self.command(table, index, True)
        if expect_err is not None and err != expect_err:
            raise TableError("%s[%d] write: ERR %d, expected %d" % (
                TABLE_NAMES[table] if table < len(TABLE_NAMES) else table, index, err,
                expect_err))
        return err

    async def read_entry(self, table, index, expect_err=ERR_NONE, words=None):
        """Read an entry. Every staging word is read back when words is None."""
        err = await self.command(table, index, False)
        if expect_err is not None and err != expect_err:
            raise TableError("%s[%d] read: ERR %d, expected %d" % (
                TABLE_NAMES[table] if table < len(TABLE_NAMES) else table, index, err,
                expect_err))
        count = STAGING_WORDS if words is None else words
        values = []
        for w in range(count):
            value, bus_err = await self.bus.read(REG_TBL_DATA0 + 4 * w)
            if bus_err:
                raise TableError("TBL_DATA%d read got pslverr" % w)
            values.append(value)
        # A read replaces every staging word, the unread ones with unknown contents
        self.staging = values + [None] * (STAGING_WORDS - count)
        if err == ERR_NONE and words is None:
            above = words_entry(values) >> ENTRY_BITS.get(table, 512)
            if above:
                raise TableError("%s[%d] read: bits above the entry are 0x%x" % (
                    TABLE_NAMES[table], index, above))
        return words_entry(values)

    # Typed helpers
    async def write_session(self, index, **fields):
        return await self.write_entry(SESSION, index, session_entry(**fields),
                                      expect_err=ERR_ENTRY if fields.get("tcp") and
                                      fields.get("any_src_port") else ERR_NONE)

    async def write_desc(self, session, descriptor, **fields):
        return await self.write_entry(DESC, desc_index(session, descriptor),
                                      desc_entry(**fields))

    async def write_limit(self, index, **fields):
        return await self.write_entry(LIMIT, index, limit_entry(**fields))

    async def write_key_writes(self, writes):
        """Issue the slot writes a KeyPlacer returned, in order."""
        for table, slot, entry in writes:
            await self.write_entry(table, slot, entry)

    async def place_key(self, placer, value, space, index):
        await self.write_key_writes(placer.insert(value, space, index))

    async def read_exposure(self, index):
        entry = await self.read_entry(EXPOSURE, index, words=ENTRY_WORDS[EXPOSURE])
        return exposure_fields(entry)

    async def write_exposure(self, index, open_buy=0, open_sell=0, position=0):
        return await self.write_entry(EXPOSURE, index,
                                      exposure_entry(open_buy, open_sell, position))

    async def release(self, index, side, qty):
        return await self.write_entry(RELEASE, index, command_entry(side, qty))

    async def fill(self, index, side, qty):
        return await self.write_entry(FILL, index, command_entry(side, qty))

    async def write_tcp_seq(self, session, expected, valid=True):
        return await self.write_entry(TCP_SEQ, session, tcp_seq_entry(expected, valid))

    async def read_tcp_seq(self, session):
        entry = await self.read_entry(TCP_SEQ, session, words=ENTRY_WORDS[TCP_SEQ])
        return tcp_seq_fields(entry)


# Registers
class Registers:
    """Named register and counter access over the same bus as TableAccess."""

    def __init__(self, bus):
        self.bus = bus

    async def write(self, addr, value, expect_err=0):
        err = await self.bus.write(addr, value)
        if expect_err is not None and err != expect_err:
            raise AssertionError("write 0x%03x = 0x%x: pslverr %d, expected %d" % (
                addr, value, err, expect_err))
        return err

    async def read(self, addr, expect_err=0):
        value, err = await self.bus.read(addr)
        if expect_err is not None and err != expect_err:
            raise AssertionError("read 0x%03x: pslverr %d, expected %d" % (
                addr, err, expect_err))
        return value

    async def counter(self, name):
        return await self.read(counter_addr(name))

    async def counters(self, names=COUNTERS):
        return {name: await self.counter(name) for name in names}

    async def status(self):
        value = await self.read(REG_STATUS)
        return {"init_done": value & 1, "kill_active": (value >> 1) & 1,
                "kill_pin": (value >> 2) & 1, "irq": (value >> 3) & 1}

    async def set_kill(self, on):
        await self.write(REG_CTRL, CTRL_KILL if on else 0)

    async def clear_counters(self, keep_kill=False):
        await self.write(REG_CTRL, CTRL_CNT_CLEAR | (CTRL_KILL if keep_kill else 0))

    async def set_default_pass(self, on):
        await self.write(REG_DEFAULT_ACTION, int(bool(on)))

    async def set_max_frame(self, length):
        await self.write(REG_MAX_FRAME, length)

    async def set_seeds(self, seed0, seed1):
        await self.write(REG_HASH_SEED0, seed0)
        await self.write(REG_HASH_SEED1, seed1)

    async def log_head(self):
        """The oldest reject log entry as a dict, or None when the log is empty."""
        count = await self.read(REG_LOG_STATUS) & 0x3F
        if not count:
            return None
        head0 = await self.read(REG_LOG_HEAD0)
        head1 = await self.read(REG_LOG_HEAD1)
        seq = await self.read(REG_LOG_SEQ)
        ts_lo = await self.read(REG_LOG_TS_LO)
        ts_hi = await self.read(REG_LOG_TS_HI)
        return {
            "count": count, "reason": get(head0, 0, 5), "class": get(head0, 5, 3),
            "msg_index": get(head0, 8, 9), "session": get(head0, 17, 5),
            "session_valid": get(head0, 24, 1), "msg_valid": get(head0, 25, 1),
            "instr_valid": get(head0, 26, 1), "tcp": get(head0, 27, 1),
            "instr": get(head1, 0, 12), "seq": seq, "ts": (ts_hi << 32) | ts_lo,
        }

    async def log_pop(self, expect_err=0):
        return await self.write(REG_LOG_POP, 1, expect_err=expect_err)
