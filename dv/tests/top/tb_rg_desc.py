"""Risk gate top: descriptor writes, one descriptor of a session's row at a time."""

import cocotb

from model import amb_rg_model as M
from model.amb_rg_model import R
from tb import rg_env as E
from tb import rg_frames as F
from tb.rg_env import cycle_now, start_env

SESSION = 9
ROWS = (SESSION - 1, SESSION, SESSION + 1)
DESCRIPTORS = 16
BUSY_LIMIT = 544
MESSAGE_SIZE = 32
MOVED_SIZE = 48
# Last byte of the UDP destination port in an untagged frame
PORT_END_OFFSET = 37

# Two-byte big-endian type at message offset 1, so type codes use all 16 bits
LAYOUT = F.Layout(len_offset=0, type_offset=1, type_w2=True)

# Class, side mode and whether the quantity is left out, per descriptor of every row
KINDS = [(M.NEW, 0, False), (M.REPLACE, 0, False), (M.CANCEL, 0, False), (M.NEW, 1, False),
         (M.PASS, 0, False), (M.NEW, 2, False), (M.BLOCK, 0, False), (M.REPLACE, 0, False),
         (M.NEW, 3, False), (5, 0, False), (M.NEW, 0, True), (6, 0, False),
         (M.NEW, 0, False), (7, 0, False), (M.PASS, 0, False), (M.NEW, 0, False)]
PASSING = [d for d, (cls, side_mode, no_qty) in enumerate(KINDS)
           if cls in (M.CANCEL, M.PASS) or (cls in (M.NEW, M.REPLACE) and side_mode != 3
                                             and not no_qty)]
ORDERS = [d for d in PASSING if KINDS[d][0] in (M.NEW, M.REPLACE)]
FILLERS = [d for d in PASSING if d not in ORDERS]

# Field orders tried in turn: instrument, side, price, quantity
ROTATIONS = [(0, 1, 2, 3), (3, 2, 1, 0), (2, 0, 3, 1), (1, 3, 0, 2)]


def port(session):
    return 9600 + session


def type_code(session, d, variant):
    return ((session * 0x0B3 + d * 0x1101 + variant * 0x2E9D) ^ 0x5A5A) & 0xFFFF


def order_fields(salt, side_mode, no_qty):
    widths = [2 + salt % 7, 1 + salt % 2, 3 + (salt // 2) % 6, 1 + (salt // 3) % 4]
    fields = [None] * 4
    offset = 3 + salt % 4
    for f in ROTATIONS[salt % 4]:
        enable = not (f == 3 and no_qty) and not (f == 1 and side_mode and salt % 2)
        fields[f] = M.RoleField(offset, widths[f], le=bool((salt >> f) & 1),
                                signed=f != 2 or salt % 3 != 0, enable=enable)
        offset += widths[f]
    return fields


def spare_fields(salt):
    """Role fields that CANCEL, PASS and BLOCK descriptors hold but never use."""
    return [M.RoleField((37 + 29 * salt + 61 * f) % 512, 1 + (salt + f) % 8,
                        le=bool((salt + f) & 1), signed=bool((salt + f) & 2),
                        enable=bool((salt + f) & 4)) for f in range(4)]


def descriptor(session, d, variant=0):
    cls, side_mode, no_qty = KINDS[d]
    salt = d + 16 * session + 48 * variant
    if cls in (M.NEW, M.REPLACE):
        fields = order_fields(salt, side_mode, no_qty)
    else:
        fields = spare_fields(salt)
    return M.Descriptor(type_code=type_code(session, d, variant), valid=True, cls=cls,
                        side_mode=side_mode, fields=fields)


def moved(desc):
    """The same type with its order fields past the first 32 bytes, where a message built by
    message() carries a sell far below the collar."""
    fields = [M.RoleField(32, 2, enable=True), M.RoleField(34, 1, enable=True),
              M.RoleField(35, 4, le=True, signed=True, enable=True),
              M.RoleField(39, 2, le=True, enable=True)]
    return M.Descriptor(type_code=desc.type_code, valid=True, cls=M.NEW, side_mode=0,
                        fields=fields)


def instrument(d):
    return E.instrument(d % 8)


def values(d):
    """Instrument value, side code, price and quantity of descriptor d's orders."""
    side = E.BUY if d % 2 == 0 else E.SELL
    return [instrument(d)[0], side, 10000 + 7 * d - 50, 3 + d]


def message(desc, d, moved_too=False):
    fields = []
    if desc.cls in (M.NEW, M.REPLACE):
        for role, value in zip(desc.fields, values(d)):
            if role.enable:
                fields.append(F.Field(role.offset, role.width, value, role.le))
    if not moved_too:
        return F.message(LAYOUT, MESSAGE_SIZE, desc.type_code, fields)

    # The moved layout reads a sell of 77 at 5000
    fields += [F.Field(32, 2, instrument(d)[0]), F.Field(34, 1, E.SELL),
               F.Field(35, 4, 5000, le=True), F.Field(39, 2, 77, le=True)]
    return F.message(LAYOUT, MOVED_SIZE, desc.type_code, fields)


def unknown_message(code):
    return F.message(LAYOUT, MESSAGE_SIZE, code)


def frame(session, *messages):
    return E.udp_frame(b"".join(messages), dport=port(session))


def expected(d):
    """Outcome and reason of a frame whose one message uses descriptor d."""
    cls, side_mode, no_qty = KINDS[d]
    if cls >= M.BLOCK:
        return "reject", R["BLOCK"]
    if cls in (M.NEW, M.REPLACE) and no_qty:
        return "reject", R["DESC"]
    if cls in (M.NEW, M.REPLACE) and side_mode == 3:
        return "reject", R["SIDE"]
    return "pass", 0


# Type codes and entries never repeat, and within a row no two entries share a word
_CODES = [type_code(s, d, v) for s in ROWS for d in range(DESCRIPTORS) for v in range(3)]
assert len(set(_CODES)) == len(_CODES)
_ENTRIES = {(s, v): [descriptor(s, d, v).entry() for d in range(DESCRIPTORS)]
            for s in ROWS for v in range(3)}
assert len({e for row in _ENTRIES.values() for e in row}) == len(ROWS) * 3 * DESCRIPTORS
assert all(len({(e >> (32 * word)) & E.MASK32 for e in row}) == DESCRIPTORS
           for row in _ENTRIES.values() for word in range(3))


class Rows:
    """Our record of every descriptor of the three rows, and the timed commands on them."""

    def __init__(self, env):
        self.env = env
        self.entries = {}
        self.busy = []

    def current(self, session, d):
        entry = self.entries[session * DESCRIPTORS + d]
        return M.Descriptor.decode(entry)

    def valid(self, session, d):
        return (self.entries.get(session * DESCRIPTORS + d, 0) >> 16) & 1

    async def wait_busy(self, access):
        """Poll TBL_STATUS back to back. Return the first access cycle of the read that found
        BUSY clear, and fail when BUSY still read 1 more than 544 cycles after access."""
        env = self.env
        last_busy = None
        while True:
            value, err, first, done = await env.apb.transfer(M.REG_TBL_STATUS, False)
            assert not err, "TBL_STATUS read gave pslverr in cycle %d" % first
            if value & 1:
                assert not (value >> 1) & 7, "ERR %d while BUSY" % ((value >> 1) & 7)
                assert first - access <= BUSY_LIMIT, \
                    "BUSY read 1 in cycle %d, %d cycles after TBL_CMD" % (first, first - access)
                last_busy = first
                continue
            env.model.table_done(first)
            assert (value >> 1) & 7 == env.model.tbl_err, \
                "TBL_STATUS.ERR %d, expected %d" % ((value >> 1) & 7, env.model.tbl_err)
            self.busy.append(0 if last_busy is None else last_busy - access)
            return first

    async def write(self, session, d, desc):
        """Stage and write one descriptor now. Return the access and BUSY-clear cycles."""
        env = self.env
        index = session * DESCRIPTORS + d
        entry = desc.entry()
        await env._stage(entry)
        await env.reg_write(M.REG_TBL_INDEX, index)
        await env.reg_write(M.REG_TBL_CMD, M.DESC | M.TBL_CMD_WRITE)
        access = env.last_access
        assert env.model.tbl_err == M.ERR_NONE
        self.entries[index] = entry
        return access, await self.wait_busy(access)

    async def write_at(self, session, d, desc, access):
        """Write one descriptor with its TBL_CMD access in exactly cycle access."""
        env = self.env
        index = session * DESCRIPTORS + d
        entry = desc.entry()
        await env._stage(entry)
        await env.reg_write(M.REG_TBL_INDEX, index)
        assert cycle_now() < access - 1, "too late to write TBL_CMD in cycle %d" % access
        await env.until(access - 1)
        await env.reg_write(M.REG_TBL_CMD, M.DESC | M.TBL_CMD_WRITE, setup_now=True)
        assert env.last_access == access
        self.entries[index] = entry
        return await self.wait_busy(access)

    async def read(self, index):
        env = self.env
        await env.reg_write(M.REG_TBL_INDEX, index)
        await env.reg_write(M.REG_TBL_CMD, M.DESC)
        await self.wait_busy(env.last_access)
        entry = 0
        for word in range(16):
            entry |= await env.reg_read(M.REG_TBL_DATA0 + 4 * word) << (32 * word)
        return entry

    async def check(self, sessions=ROWS, descriptors=range(DESCRIPTORS), when=""):
        """Read back descriptors and compare them with the record. A descriptor never
        written must read with VALID clear and nothing outside its fields."""
        wrong = []
        for session in sessions:
            for d in descriptors:
                index = session * DESCRIPTORS + d
                got = await self.read(index)
                want = self.entries.get(index)
                if want is None:
                    if got & (1 << 16) or got & ~M.DESC_MASK:
                        wrong.append("%d.%d never written reads 0x%x" % (session, d, got))
                elif got != want & M.DESC_MASK:
                    wrong.append("%d.%d reads 0x%x, written 0x%x" % (session, d, got, want))
        assert not wrong, "%s: %s" % (when, "; ".join(wrong[:12]))


async def setup(env):
    """Sessions, keys and limits for the three rows' orders."""
    for session in ROWS:
        entry = E.layout_session(dst_port=port(session), type_offset=1, type_w2=True).entry()
        await env.table_write(M.SESSION, session, entry)
    for k in range(8):
        value, index = E.instrument(k)
        await env.add_key(value, index)
        await env.table_write(M.LIMIT, index, E.open_limit().entry())


async def fill_rows(rows):
    for session in ROWS:
        for d in range(DESCRIPTORS):
            await rows.write(session, d, descriptor(session, d))


def check_outcome(result, outcome, reason, what):
    assert (result.outcome, result.reason) == (outcome, reason), \
        "%s: model has %s reason %d, the test expects %s reason %d" % (
            what, result.outcome, result.reason, outcome, reason)


async def frames_of_every_type(env, rows, sessions, unknown_codes=()):
    """One frame per valid descriptor of each session, one of all passing types together,
    and one per unknown code, all checked by the environment against the model."""
    sent = []
    for session in sessions:
        for d in range(DESCRIPTORS):
            if rows.valid(session, d):
                desc = rows.current(session, d)
                sent.append((frame(session, message(desc, d)), expected(d), (session, d)))
        passing = [message(rows.current(session, d), d) for d in PASSING
                   if rows.valid(session, d)]
        if passing:
            sent.append((frame(session, *passing), ("pass", 0), (session, "passing")))
    for session, code in unknown_codes:
        sent.append((frame(session, unknown_message(code)), ("reject", R["UNKNOWN_TYPE"]),
                     (session, "type 0x%04x" % code)))
    results = await env.send_all([data for data, _, _ in sent])
    for result, (_, (outcome, reason), what) in zip(results, sent):
        check_outcome(result, outcome, reason, "frame of %s" % (what,))
    return results


@cocotb.test()
async def every_descriptor_of_a_row_in_turn(dut):
    """Each descriptor of one session is written in turn, and after every write the whole
    row and both neighbouring rows read back as written, then as rewritten in reverse order
    and as invalidated, with frames of every type between and invalid rows after a reset."""
    env = await start_env(dut, watchdog_cycles=1500000)
    rows = Rows(env)
    await setup(env)
    await rows.check(when="after initialization")

    # Neighbours, one row whole and one with its odd descriptors never written
    for d in range(DESCRIPTORS):
        await rows.write(SESSION - 1, d, descriptor(SESSION - 1, d))
    for d in range(0, DESCRIPTORS, 2):
        await rows.write(SESSION + 1, d, descriptor(SESSION + 1, d))

    for d in range(DESCRIPTORS):
        await rows.write(SESSION, d, descriptor(SESSION, d))
        await rows.check(when="after writing %d.%d" % (SESSION, d))
    unwritten = [(SESSION + 1, type_code(SESSION + 1, d, 0)) for d in (1, 15)]
    await frames_of_every_type(env, rows, ROWS, unwritten)

    # Every descriptor of the row again, now over valid entries
    for d in reversed(range(DESCRIPTORS)):
        await rows.write(SESSION, d, descriptor(SESSION, d, variant=1))
        await rows.check(when="after rewriting %d.%d" % (SESSION, d))
    stale = [(SESSION, type_code(SESSION, d, 0)) for d in (0, 7, 15)]
    await frames_of_every_type(env, rows, [SESSION], stale)

    # A write with VALID clear keeps its fields and drops the type from matching
    for d in (3, 12):
        desc = descriptor(SESSION, d, variant=1)
        desc.valid = False
        await rows.write(SESSION, d, desc)
        await rows.check(when="after invalidating %d.%d" % (SESSION, d))
    invalid = [(SESSION, type_code(SESSION, d, 1)) for d in (3, 12)]
    await frames_of_every_type(env, rows, [], invalid)

    # Reset leaves RAM contents but clears every valid bit
    await env.quiet()
    await env.reset()
    rows.entries = {}
    await rows.check(when="after a reset")
    await setup(env)
    gone = [(session, type_code(session, d, variant)) for session, d, variant in
            ((SESSION - 1, 0, 0), (SESSION, 0, 1), (SESSION, 15, 1), (SESSION + 1, 14, 0))]
    await frames_of_every_type(env, rows, [], gone)
    env.log.info("longest BUSY %d cycles over %d descriptor commands"
                 % (max(rows.busy), len(rows.busy)))
    await env.finish()


async def race_setup(dut):
    env = await start_env(dut, watchdog_cycles=600000)
    rows = Rows(env)
    await setup(env)
    await fill_rows(rows)
    return env, rows


async def send_racing_neighbours(env, rows):
    """A frame of each neighbouring row right behind the one in flight, so that their row
    reads meet the descriptor command."""
    sent = []
    for session, d in ((SESSION + 1, 0), (SESSION - 1, 15), (SESSION + 1, 1)):
        data = frame(session, message(rows.current(session, d), d),
                     *[message(rows.current(session, k), k) for k in FILLERS])
        sent.append(env.send(data, gap_words=1))
    return sent


async def write_around_frame(env, rows, d, desc, data, access_at, next_data, racing):
    """Send data from a known cycle, write descriptor d of the row in the cycle access_at
    gives for that frame, and send next_data as soon as BUSY reads 0. With racing set, frames
    of the neighbouring rows follow data at the minimum gap and next_data waits for them."""
    start = cycle_now() + 120
    rx = env.send(data, start_at=start, gap_words=1)
    neighbours = await send_racing_neighbours(env, rows) if racing else []
    access = access_at(start, data)
    clear = await rows.write_at(SESSION, d, desc, access)
    after = env.send(next_data)
    await env.quiet()
    assert rx.start_cycle == start
    assert after.start_cycle > clear
    for other in neighbours:
        check_outcome(other.result, "pass", 0, "neighbouring frame racing the write")
    env.log.info("write in cycle %d during the frame from %d to %d, BUSY read 0 in cycle %d, "
                 "neighbouring rows from %s, next frame of the row from cycle %d"
                 % (access, start, rx.term_cycle, clear,
                    [int(other.start_cycle) for other in neighbours], after.start_cycle))
    return rx.result, after.result


def after_term(start, data):
    return M.byte_cycle(start, len(data)) + 1


def after_port(start, data):
    return M.byte_cycle(start, PORT_END_OFFSET) + 9


@cocotb.test()
async def descriptor_write_after_frame_end(dut):
    """A descriptor written in the first cycle after a frame's /T/ leaves that frame on the
    old entry, and the first frame whose /S/ comes after BUSY clears uses the new one. The
    second write back meets frames of the neighbouring rows."""
    env, rows = await race_setup(dut)
    d = 0
    old = rows.current(SESSION, d)
    new = moved(old)
    others = [message(rows.current(SESSION, k), k) for k in PASSING if k != d]
    before = await env.send_wait(frame(SESSION, message(old, d, True), *others))
    check_outcome(before, "pass", 0, "frame before the write")

    # The frame ends with a message of the rewritten type
    data = frame(SESSION, message(old, d, True), *others, message(old, d, True))
    next_data = frame(SESSION, *others[:3], message(old, d, True), *others[3:])
    last, after = await write_around_frame(env, rows, d, new, data, after_term, next_data,
                                           racing=False)
    check_outcome(last, "pass", 0, "frame whose /T/ came before the write")
    check_outcome(after, "reject", R["COLLAR"], "first frame after BUSY cleared")
    assert after.record["msg_index"] == 3
    await rows.check(when="after the write behind /T/")

    last, after = await write_around_frame(env, rows, d, old, data, after_term, next_data,
                                           racing=True)
    check_outcome(last, "reject", R["COLLAR"], "frame whose /T/ came before the write back")
    assert last.record["msg_index"] == 0
    check_outcome(after, "pass", 0, "first frame after the write back")
    await rows.check(when="after the write back behind /T/")
    await env.finish()


@cocotb.test()
async def descriptor_write_inside_a_frame(dut):
    """A descriptor written 9 cycles after a frame's destination port ended, while messages
    of its type are still to come, leaves that frame whole on the old entry, and the first
    frame whose /S/ comes after BUSY clears uses the new one. The second write back meets
    frames of the neighbouring rows."""
    env, rows = await race_setup(dut)
    d = DESCRIPTORS - 1
    old = rows.current(SESSION, d)
    new = moved(old)
    orders = [message(rows.current(SESSION, k), k) for k in ORDERS if k != d]
    fillers = [message(rows.current(SESSION, k), k) for k in FILLERS]
    before = await env.send_wait(frame(SESSION, message(old, d, True), *fillers))
    check_outcome(before, "pass", 0, "frame before the write")

    # Messages of the rewritten type at the start, the middle and the end
    data = frame(SESSION, message(old, d, True), *(fillers * 6), message(old, d, True),
                 *orders[:4], message(old, d, True))
    next_data = frame(SESSION, *fillers, message(old, d, True))
    inside, after = await write_around_frame(env, rows, d, new, data, after_port, next_data,
                                             racing=False)
    assert inside.term_cycle > after_port(inside.start_cycle, data) + 100
    check_outcome(inside, "pass", 0, "frame in flight during the write")
    assert [m.desc for m in inside.messages].count(d) == 3
    check_outcome(after, "reject", R["COLLAR"], "first frame after BUSY cleared")
    assert after.record["msg_index"] == len(fillers)
    await rows.check(when="after the write inside a frame")

    inside, after = await write_around_frame(env, rows, d, old, data, after_port, next_data,
                                             racing=True)
    check_outcome(inside, "reject", R["COLLAR"], "frame in flight during the write back")
    assert inside.record["msg_index"] == 0
    check_outcome(after, "pass", 0, "first frame after the write back")
    await rows.check(when="after the write back inside a frame")
    await env.finish()


class Traffic:
    """Short frames back to back at one idle word, each with one message of a descriptor
    that no write in flight touches."""

    def __init__(self, env, rows, stable):
        self.env = env
        self.rows = rows
        self.stable = stable
        self.sent = []
        self.running = True

    async def run(self):
        k = 0
        while self.running:
            ahead = [rx for rx in self.sent if rx.start_cycle is None]
            if len(ahead) < 3:
                session, d = self.stable[k % len(self.stable)]
                k += 1
                desc = self.rows.current(session, d)
                self.sent.append(self.env.send(frame(session, message(desc, d)), gap_words=1))
            await self.env.cycles(4)


@cocotb.test()
async def descriptor_writes_racing_other_rows(dut):
    """Half of a row is rewritten three times while short frames of both neighbouring rows
    and of the row's other half arrive back to back, then the other half, and every
    descriptor command is followed by reads that race the same traffic."""
    env, rows = await race_setup(dut)
    halves = [range(0, 8), range(8, 16)]
    for half in range(2):
        written, used = halves[half], halves[1 - half]
        stable = [(session, d) for session in (SESSION - 1, SESSION + 1)
                  for d in range(DESCRIPTORS)] + [(SESSION, d) for d in used]
        stable.sort(key=lambda pair: (pair[1], pair[0]))
        traffic = Traffic(env, rows, stable)
        cocotb.start_soon(traffic.run())
        commands = len(rows.busy)
        for variant in (1, 2, 0):
            for d in written:
                await rows.write(SESSION, d, descriptor(SESSION, d, variant))
                neighbours = [k for k in (d - 1, d, d + 1) if 0 <= k < DESCRIPTORS]
                await rows.check([SESSION], neighbours, "racing %d.%d" % (SESSION, d))
                await rows.check([SESSION - 1, SESSION + 1], [d], "racing %d.%d" % (SESSION, d))
            await rows.check(when="after variant %d of half %d" % (variant, half))
        traffic.running = False
        await env.quiet()
        for rx in traffic.sent:
            session = int.from_bytes(rx.data[36:38], "big") - 9600
            type_value = int.from_bytes(rx.data[42 + 1:42 + 3], "big")
            d = [k for k in range(DESCRIPTORS)
                 if rows.current(session, k).type_code == type_value][0]
            check_outcome(rx.result, *expected(d), "traffic frame of %d.%d" % (session, d))
        env.log.info("half %d: %d frames during %d descriptor commands, BUSY up to %d cycles"
                     % (half, len(traffic.sent), len(rows.busy) - commands,
                        max(rows.busy[commands:])))
    await env.finish()
