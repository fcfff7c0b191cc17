"""Cocotb tests of amb_oe_conn against a reference of the connection rules."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

CONNS = 16
MASK = 0xFFFF_FFFF

CLOSED, SYN_SENT, ESTABLISHED, FIN_WAIT_1, FIN_WAIT_2 = 0, 1, 2, 3, 4
CLOSING, TIME_WAIT, CLOSE_WAIT, LAST_ACK = 5, 6, 7, 8
DATA_STATES = (ESTABLISHED, FIN_WAIT_1, CLOSING, CLOSE_WAIT, LAST_ACK)
FIN_STATES = (FIN_WAIT_1, CLOSING, LAST_ACK)

F_FIN, F_SYN, F_RST, F_PSH, F_ACK = 1, 2, 4, 8, 16

K_NONE, K_DATA, K_RESEND, K_ACK, K_PROBE, K_SYN, K_FIN, K_RST = 0, 1, 2, 3, 4, 5, 6, 7

P_NONE, P_CANCEL, P_UNDERRUN, P_SUM = 0, 1, 3, 4

CMD_OPEN, CMD_CLOSE, CMD_ABORT = 3, 4, 5

T_NONE, T_RETX, T_PERSIST, T_TIME_WAIT = 0, 1, 2, 3

DUES = ("syn", "fin", "rst", "ack", "dupack", "wupd", "probe")

RESET_CYCLES = 3

LOOK_MASK = (1 << 21) - 1

# Descriptor positions: the index in bits 9:0 and the wrap bit in bit 10
INDEX = 0x3FF
POS_MASK = 0x7FF

# Look-up answer latency and the places of the answer queue
LOOK_LAT = 3
LOOK_QUEUE = 4


def lt(a, b):
    """a before b modulo 2^32."""
    diff = (b - a) & MASK
    return 0 < diff < 0x8000_0000


def le(a, b):
    return a == b or lt(a, b)


def fits_window(seq, length, una, wnd):
    """A message of length bytes from seq ends at or before una + wnd."""
    return ((seq + length - una) & MASK) <= wnd


class Config:
    def __init__(self, tick=4, rto_init=3, rto_max=12, retry_limit=3, persist=5, time_wait=6,
                 log2=6):
        self.tick = tick
        self.rto_init = rto_init
        self.rto_max = rto_max
        self.retry_limit = retry_limit
        self.persist = persist
        self.time_wait = time_wait
        self.iss = [(0x1000_0000 * c + 0xFFFF_F000 + 37 * c) & MASK for c in range(CONNS)]
        self.log2 = [log2] * CONNS


class Conn:
    """One connection as the specification describes it."""

    def __init__(self):
        self.state = CLOSED
        self.una = self.ptr = self.max = 0
        self.wnd = 0
        self.wl1 = self.wl2 = 0
        self.pdesc = 0
        self.rnxt = 0
        self.irs = 0
        self.mss = 536
        self.fseq = 0
        self.fsent = False
        self.dup = 0
        self.rto = 0
        self.retries = 0
        self.due = {name: False for name in DUES}
        # What the data frame on the wire settled
        self.wire = set()
        # Bytes from SND.MAX to the end of its message, MAX.DESC, and whether look-ups of the
        # connection became void in the cycle before
        self.rest = 0
        self.known = False
        self.mdesc = 0
        self.void = False
        self.tkind = T_NONE
        self.tcount = 0
        self.texp = False
        self.waited = False
        self.rearm = False

    def limit(self):
        return min(1460, self.mss)


class Model:
    """The connection rules, applied once a cycle in the order of Events that meet."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.conns = [Conn() for _ in range(CONNS)]
        self.scan = 0
        self.head_prev = [0] * CONNS
        self.abort_pend = set()
        self.pulses = {}
        # Length look-up: the request, the requests on their way to the answer (oldest last),
        # the held answer, the queue, the read in flight and the lengths RAM
        self.look_req = None
        self.look_tags = [None] * LOOK_LAT
        self.look_hold = None
        self.look_queue = []
        self.look_read = None
        self.look_turn = 0
        self.lengths = {}
        self.look_word = None
        self.stats = {"reowed": 0, "reject_ack": 0, "length_admitted": 0, "length_read": 0,
                      "look_prio": 0, "look_rr": 0, "look_none": 0, "look_miss": 0,
                      "look_void": 0, "look_head": 0, "look_held": 0, "persist_held": 0,
                      "look_wait": 0, "look_deferred": 0, "jump": 0}

    @staticmethod
    def timer_want(state, una, ptr, snd_max, nxt, fits):
        if state == TIME_WAIT:
            return T_TIME_WAIT
        if state == CLOSED:
            return T_NONE
        if lt(una, snd_max):
            return T_RETX
        if state in DATA_STATES and lt(ptr, nxt) and not fits:
            return T_PERSIST
        return T_NONE

    def ring_next(self, c, pos):
        """The next position around the connection's ring, the wrap bit flipping as the
        index wraps."""
        mask = (1 << min(self.cfg.log2[c], 10)) - 1
        wrap = (pos & mask) == mask
        return (pos & 0x400) ^ (0x400 if wrap else 0) | (pos & ~mask & INDEX) | ((pos + 1) & mask)

    def ring_dist(self, c, a, b):
        """Steps from position a forward to position b around the connection's ring."""
        lap = 1 << min(self.cfg.log2[c], 10)

        def place(pos):
            return (lap if pos & 0x400 else 0) | (pos & (lap - 1))

        return (place(b) - place(a)) % (2 * lap)

    @staticmethod
    def ring_place(index, head):
        """Position of an index at or after the head."""
        return ((head & 0x400) ^ (0x400 if index < (head & INDEX) else 0)) | index

    @staticmethod
    def max_fits(s, adm_len):
        """The message at SND.MAX fits the window, or its length is not known. adm_len is the
        length of an admission at SND.MAX in this cycle."""
        if s.known:
            return fits_window(s.max, s.rest, s.una, s.wnd)
        if adm_len is not None:
            return fits_window(s.max, adm_len, s.una, s.wnd)
        return True

    def look_begin(self, inp, voided, holding):
        """The look-up at the start of a cycle, from the registered state: the connections
        with a request on its way, the room on both paths, the answer that arrives, the
        read that can leave and the compare of the word read in the cycle before. An answer
        of a connection whose rewind waits or is on acc_rewind_* is discarded."""
        adm = inp.get("adm")
        st = {}
        busy = set()
        if self.look_req:
            busy.add(self.look_req["conn"])
        for t in self.look_tags:
            if t and t["live"]:
                busy.add(t["conn"])
        for e in self.look_queue:
            if e["live"]:
                busy.add(e["conn"])
        for x in (self.look_hold, self.look_read):
            if x:
                busy.add(x["conn"])
        st["busy"] = busy
        st["prio_busy"] = bool(self.look_hold or (self.look_req and self.look_req["prio"])
                               or any(t and t["prio"] for t in self.look_tags))
        st["rr_count"] = (int(bool(self.look_req and not self.look_req["prio"]))
                          + sum(1 for t in self.look_tags if t and not t["prio"])
                          + len(self.look_queue))
        ans = inp.get("look_answer")
        tag = self.look_tags[-1]
        assert bool(ans) == bool(tag), f"look-up answer {ans} for request {tag}"
        st["answer"] = None
        taken = bool(ans) and tag["live"] and not voided[tag["conn"]]
        if taken and holding[tag["conn"]]:
            self.stats["look_wait"] += 1
            taken = False
        if taken and ans["found"]:
            st["answer"] = {"conn": tag["conn"], "desc": ans["desc"] & INDEX,
                            "prio": tag["prio"]}
        if taken and not ans["found"]:
            self.stats["look_none"] += 1
        if ans and (not tag["live"] or voided[tag["conn"]]):
            self.stats["look_void"] += 1
        hold_live = self.look_hold is not None and not voided[self.look_hold["conn"]]
        head = self.look_queue[0] if self.look_queue else None
        head_live = head is not None and head["live"] and not voided[head["conn"]]
        st["read"] = None
        if adm is None and (hold_live or head_live):
            st["read"] = self.look_hold if hold_live else head
            if hold_live and self.look_hold["prio_wait"]:
                self.stats["look_held"] += 1
        st["hold_pop"] = self.look_hold is not None and (not hold_live or adm is None)
        st["queue_pop"] = head is not None and (not head_live or (adm is None and not hold_live))
        if self.look_hold is not None and hold_live and adm is not None:
            self.look_hold["prio_wait"] = True
        # Compare
        st["result"] = None
        read = self.look_read
        if read is not None:
            if voided[read["conn"]]:
                self.stats["look_void"] += 1
            else:
                word = self.look_word
                assert word is not None, f"look-up read descriptor {read['desc']:#x}, never written"
                dist = (read["max"] - word[0]) & LOOK_MASK
                assert dist < 1 << 20, f"look-up of {read['desc']:#x} passed SND.MAX"
                if dist < word[1]:
                    st["result"] = (read["conn"], word[1] - dist)
                else:
                    self.stats["look_miss"] += 1
        return st

    def look_end(self, st, adm, wants, maxes, voided, prio):
        """Request, answers, queue, read and the lengths RAM at the end of the cycle."""
        prio_go = prio is not None and not st["prio_busy"]
        wanting = [c for c in range(CONNS) if wants[c]]
        rr_go = bool(wanting) and not prio_go and st["rr_count"] < LOOK_QUEUE
        req = self.look_req
        old_tags = self.look_tags
        tags = [None] * LOOK_LAT
        tags[0] = dict(req) if req else None
        for i in range(1, LOOK_LAT):
            t = old_tags[i - 1]
            tags[i] = dict(t, live=t["live"] and not voided[t["conn"]]) if t else None
        self.look_tags = tags
        self.look_req = None
        if prio_go:
            self.look_req = {"conn": prio, "desc": self.conns[prio].mdesc, "prio": True,
                             "live": True}
            self.stats["look_prio"] += 1
        elif rr_go:
            pick = ([c for c in wanting if c >= self.look_turn] or wanting)[0]
            self.look_req = {"conn": pick, "desc": self.conns[pick].mdesc, "prio": False,
                             "live": True}
            self.look_turn = (pick + 1) % CONNS
            self.stats["look_rr"] += 1
        ans = st["answer"]
        if ans and ans["prio"]:
            assert self.look_hold is None or st["hold_pop"]
            self.look_hold = {"conn": ans["conn"], "desc": ans["desc"], "prio_wait": False}
        elif st["hold_pop"]:
            self.look_hold = None
        queue = [dict(e, live=e["live"] and not voided[e["conn"]]) for e in self.look_queue]
        if st["queue_pop"]:
            queue.pop(0)
        if ans and not ans["prio"]:
            queue.append({"conn": ans["conn"], "desc": ans["desc"], "live": True})
        assert len(queue) <= LOOK_QUEUE
        self.look_queue = queue
        rd = st["read"]
        self.look_read = None
        if rd is not None:
            self.look_read = {"conn": rd["conn"], "desc": rd["desc"],
                              "max": maxes[rd["conn"]] & LOOK_MASK}
        if adm is not None:
            self.lengths[adm["desc"] & INDEX] = (adm["seq"] & LOOK_MASK, adm["len"])
        elif rd is not None:
            self.look_word = self.lengths.get(rd["desc"])

    def go_back(self, s, head, sets):
        s.ptr = s.una
        s.pdesc = head
        if s.state == SYN_SENT:
            sets.add("syn")
        if s.state in FIN_STATES and s.fsent:
            sets.add("fin")

    def step(self, inp):
        cfg = self.cfg
        ev = {"rto": 0, "fast": 0, "rst_drop": 0, "syn_drop": 0, "ack_unsent": 0, "dup_acks": 0}
        opened = None
        new_aborts = set()
        changed = False
        adm = inp.get("adm")
        voided = [s.void for s in self.conns]
        rw = inp.get("rewind")
        holding = [bool(inp["wait"][c]) or bool(rw and rw["conn"] == c) for c in range(CONNS)]
        look = self.look_begin(inp, voided, holding)
        result = look["result"]
        wants = [s.state in DATA_STATES and lt(s.max, inp["nxt"][c]) and not s.known
                 and not (adm and adm["conn"] == c and adm["seq"] == s.max)
                 and c not in look["busy"] and not holding[c]
                 for c, s in enumerate(self.conns)]
        maxes = [s.max for s in self.conns]
        prio = None
        for c in range(CONNS):
            s = self.conns[c]
            before = s.state
            start = (s.state, s.una, s.ptr, s.max, s.rto)
            nxt = inp["nxt"][c]
            head = inp["head"][c]
            sets = set()
            rearm = False
            aborted = False
            send_rst = False
            adm_here = bool(adm and adm["conn"] == c and adm["seq"] == s.max)
            fits = self.max_fits(s, adm["len"] if adm_here else None)
            # SND.MAX given a value by any step below, and by a frame event
            max_set = False
            tx_moved = False
            head_moved = head != self.head_prev[c]

            # PTR.DESC and MAX.DESC behind the walker's head are taken as the head, and
            # look-ups from the freed position are void
            void = False
            if s.pdesc == self.head_prev[c] and head_moved:
                s.pdesc = head
            if s.mdesc == self.head_prev[c] and head_moved:
                s.mdesc = head
                void = True
                self.stats["look_head"] += 1

            # Rewind: SND.PTR and SND.MAX back to the new SND.NXT. One at or before SND.MAX
            # removes the message there. One that reaches a CLOSED or SYN_SENT connection
            # belongs to the connection before the last OPEN and is ignored.
            rewound = bool(rw and rw["conn"] == c and s.state not in (CLOSED, SYN_SENT))
            rewound_max = rewound and not lt(s.max, rw["seq"])
            rewound_pdesc = False
            if rewound:
                if not lt(s.ptr, rw["seq"]):
                    s.ptr = rw["seq"]
                    s.pdesc = rw["desc"]
                    rewound_pdesc = True
                if lt(rw["seq"], s.max):
                    s.max = rw["seq"]
                    max_set = True
                if rewound_max:
                    s.mdesc = rw["desc"]

            # A gate reject owes an acknowledgement on its frame's connection
            rj = inp.get("reject")
            if rj is not None and rj == c and s.state not in (CLOSED, SYN_SENT):
                sets.add("ack")
                self.stats["reject_ack"] += 1

            # Segment
            seg = inp.get("seg")
            if seg and seg["conn"] == c:
                fl = seg["flags"]
                if s.state == SYN_SENT:
                    if fl & F_RST:
                        ev["rst_drop"] = 1
                    elif fl & F_SYN and fl & F_ACK and seg["ack"] == (s.una + 1) & MASK:
                        s.state = ESTABLISHED
                        s.irs = seg["seq"]
                        s.rnxt = (seg["seq"] + 1) & MASK
                        s.una = seg["ack"]
                        if lt(s.ptr, s.una):
                            s.ptr = s.una
                        if lt(s.max, s.una):
                            s.max = s.una
                            max_set = True
                        s.wnd = seg["wnd"]
                        s.wl1, s.wl2 = seg["seq"], seg["ack"]
                        s.mss = seg["mss"] if seg["mss_valid"] else 536
                        s.rto = cfg.rto_init
                        s.retries = 0
                        s.dup = 0
                        s.due["syn"] = False
                        sets.add("ack")
                        rearm = True
                    elif fl & F_SYN:
                        ev["syn_drop"] = 1
                elif s.state != CLOSED:
                    if fl & F_RST:
                        if seg["seq"] == s.rnxt:
                            aborted = True
                        else:
                            ev["rst_drop"] = 1
                    elif fl & F_SYN:
                        ev["syn_drop"] = 1
                    elif seg["drop"]:
                        ev["ack_unsent"] = 1
                        sets.add("dupack")
                    else:
                        una_before = s.una
                        new_ack = False
                        if fl & F_ACK:
                            ack = seg["ack"]
                            if lt(s.una, ack):
                                s.una = ack
                                new_ack = True
                                s.rto = cfg.rto_init
                                s.retries = 0
                                s.dup = 0
                                rearm = True
                                if lt(s.ptr, s.una):
                                    s.ptr = s.una
                                if lt(s.max, s.una):
                                    s.max = s.una
                                    max_set = True
                            elif (ack == s.una and seg["len"] == 0 and not fl & F_FIN
                                  and seg["wnd"] == s.wnd and lt(s.una, s.max)):
                                ev["dup_acks"] = 1
                                if s.dup == 2:
                                    ev["fast"] = 1
                                    s.ptr = s.una
                                    s.pdesc = head
                                    rewound_pdesc = False
                                    if s.state in FIN_STATES and s.fsent:
                                        sets.add("fin")
                                s.dup = min(3, s.dup + 1)
                            elif ack == s.una:
                                s.dup = 0
                            if not lt(ack, una_before) and (
                                    lt(s.wl1, seg["seq"])
                                    or (s.wl1 == seg["seq"] and not lt(ack, s.wl2))):
                                s.wnd = seg["wnd"]
                                s.wl1, s.wl2 = seg["seq"], ack
                            if new_ack and s.fsent and lt(s.fseq, s.una):
                                s.due["fin"] = False
                                s.state = {FIN_WAIT_1: FIN_WAIT_2, CLOSING: TIME_WAIT,
                                           LAST_ACK: CLOSED}.get(s.state, s.state)
                        s.rnxt = (s.rnxt + seg["taken"]) & MASK
                        if seg["data"] in (1, 3):
                            sets.add("ack")
                        if seg["data"] == 2:
                            sets.add("dupack")
                        if seg["fin"] and s.state != CLOSED:
                            s.rnxt = (s.rnxt + 1) & MASK
                            sets.add("ack")
                            s.state = {ESTABLISHED: CLOSE_WAIT, FIN_WAIT_1: CLOSING,
                                       FIN_WAIT_2: TIME_WAIT}.get(s.state, s.state)
                        elif fl & F_FIN:
                            sets.add("ack")
            if inp.get("wupd") == c and s.state in DATA_STATES:
                sets.add("wupd")

            # Transmit event
            tx = inp.get("tx")
            if tx and tx["conn"] == c and not aborted:
                end = (tx["seq"] + tx["len"]) & MASK
                if tx["skip"]:
                    if tx.get("jump"):
                        # The walker may have moved PTR.DESC into the passed run of a
                        # region of 8 or more. A rewind's tail is past the run.
                        if rewound_pdesc:
                            pass
                        elif self.cfg.log2[c] < 3:
                            if s.pdesc == tx["desc"]:
                                s.pdesc = tx["to"]
                                self.stats["jump"] += 1
                        elif self.ring_dist(c, tx["desc"], s.pdesc) < \
                                self.ring_dist(c, tx["desc"], tx["to"]):
                            s.pdesc = tx["to"]
                            self.stats["jump"] += 1
                    elif s.pdesc == tx["desc"]:
                        s.pdesc = self.ring_next(c, s.pdesc)
                elif tx["kind"] in (K_DATA, K_RESEND):
                    # A frame met by a rewind at or before its start is dropped and settles
                    # nothing
                    s.wire = set()
                    if not (rewound and not lt(tx["seq"], rw["seq"])):
                        if s.pdesc == tx["desc"] and s.state in DATA_STATES:
                            if lt(s.ptr, end):
                                s.ptr = end
                            s.pdesc = self.ring_next(c, s.pdesc)
                        if lt(s.max, end):
                            s.max = end
                            s.mdesc = self.ring_next(c, tx["desc"])
                            max_set = True
                            tx_moved = True
                        s.wire = {name for name in ("ack", "wupd") if s.due[name]}
                        s.due["ack"] = s.due["wupd"] = False
                elif tx["kind"] == K_SYN:
                    s.due["syn"] = False
                    if s.state == SYN_SENT:
                        s.ptr = (tx["seq"] + 1) & MASK
                        if lt(s.max, s.ptr):
                            s.max = s.ptr
                            max_set = True
                elif tx["kind"] == K_FIN:
                    s.due["fin"] = s.due["ack"] = s.due["wupd"] = False
                    if s.state in FIN_STATES:
                        s.fseq = tx["seq"]
                        s.fsent = True
                        s.ptr = (tx["seq"] + 1) & MASK
                        if lt(s.max, s.ptr):
                            s.max = s.ptr
                            max_set = True
                elif tx["kind"] == K_RST:
                    s.due["rst"] = False
                elif tx["kind"] == K_PROBE:
                    s.due["probe"] = s.due["ack"] = s.due["wupd"] = False
                elif tx["kind"] == K_ACK:
                    s.due["ack"] = s.due["dupack"] = s.due["wupd"] = False

            # A frame that ends poisoned settled nothing
            fe = inp.get("end")
            if fe and fe["conn"] == c:
                if fe["poison"] != P_NONE and s.state not in (CLOSED, SYN_SENT):
                    sets |= s.wire
                    self.stats["reowed"] += int(bool(s.wire))
                s.wire = set()

            # Frame end poisoned for an underrun or a wrong sum
            if (fe and fe["conn"] == c and not aborted and fe["kind"] in (K_DATA, K_RESEND)
                    and fe["poison"] in (P_UNDERRUN, P_SUM) and s.state in DATA_STATES
                    and not lt(fe["seq"], s.una) and lt(fe["seq"], nxt) and lt(fe["seq"], s.ptr)):
                s.ptr = fe["seq"]
                s.pdesc = self.ring_place(fe["desc"] & INDEX, head)

            # Timer expiry, left for the next visit once when another event meets it
            touched = rewound or any(inp.get(k) and inp[k]["conn"] == c
                                     for k in ("seg", "tx", "end", "cmd"))
            want = self.timer_want(*start[:4], nxt, fits)
            if want == T_NONE and self.timer_want(*start[:4], nxt, False) == T_PERSIST:
                self.stats["persist_held"] += 1
            due = self.scan == c and s.texp and not s.rearm and want == s.tkind
            expire = due and (not touched
                              or (s.waited and not aborted and s.una == start[1]))
            if expire:
                if s.tkind == T_RETX:
                    if s.retries >= cfg.retry_limit:
                        aborted = True
                        send_rst = True
                    else:
                        ev["rto"] = 1
                        self.go_back(s, head, sets)
                        s.rto = min(2 * s.rto, cfg.rto_max)
                        s.retries += 1
                        rearm = True
                elif s.tkind == T_PERSIST:
                    sets.add("probe")
                    rearm = True
                elif s.tkind == T_TIME_WAIT:
                    s.state = CLOSED

            # Host command
            cmd = inp.get("cmd")
            if cmd and cmd["conn"] == c and not aborted:
                if cmd["cmd"] == CMD_OPEN and s.state == CLOSED:
                    iss = cfg.iss[c]
                    s.state = SYN_SENT
                    s.una = iss
                    s.ptr = (iss + 1) & MASK
                    s.max = iss
                    s.wnd = s.wl1 = s.wl2 = 0
                    s.pdesc = s.mdesc = head
                    s.rnxt = s.irs = 0
                    s.mss = 536
                    s.fseq = 0
                    s.fsent = False
                    s.dup = 0
                    s.rto = cfg.rto_init
                    s.retries = 0
                    for name in DUES:
                        s.due[name] = False
                    sets = {"syn"}
                    rearm = True
                    opened = c
                elif cmd["cmd"] == CMD_CLOSE and s.state in (ESTABLISHED, CLOSE_WAIT):
                    s.state = FIN_WAIT_1 if s.state == ESTABLISHED else LAST_ACK
                    sets.add("fin")
                elif cmd["cmd"] == CMD_ABORT and s.state != CLOSED:
                    aborted = True
                    send_rst = True

            # Abort
            if aborted:
                s.state = CLOSED
                s.due["rst"] = False
                new_aborts.add(c)
                if send_rst:
                    sets.add("rst")
            if s.state == CLOSED:
                for name in DUES:
                    if name != "rst":
                        s.due[name] = False
                sets &= {"rst"}
                s.wire = set()
            for name in sets:
                s.due[name] = True

            # Length of the message at SND.MAX: a look-up result and an admission there set
            # it, and a move of SND.MAX, a rewind at or before it or a state that sends no data
            # drops it. Both make look-ups of the connection void. A frame event that moved
            # SND.MAX asks for the next message at once.
            if result is not None and result[0] == c:
                s.known, s.rest = True, result[1]
                self.stats["length_read"] += 1
            if adm_here:
                s.known, s.rest = True, adm["len"]
                void = True
                self.stats["length_admitted"] += 1
            if max_set or rewound_max or s.state not in DATA_STATES:
                s.known = False
                void = True
            s.void = void
            if (tx and tx["conn"] == c and tx_moved and s.state in DATA_STATES
                    and lt((tx["seq"] + tx["len"]) & MASK, nxt)):
                if holding[c]:
                    self.stats["look_deferred"] += 1
                else:
                    prio = c

            # Timer, following the state as it stood at the start of the cycle
            load = {T_RETX: start[4], T_PERSIST: cfg.persist,
                    T_TIME_WAIT: cfg.time_wait}.get(want, 0)
            if s.rearm or want != s.tkind:
                s.tkind, s.tcount, s.texp = want, load, False
            elif inp["tick"] and want != T_NONE:
                if s.tcount == 0:
                    s.texp = True
                else:
                    s.tcount -= 1
            if expire:
                s.texp = False
            s.waited = s.texp and (s.waited or due)
            s.rearm = rearm
            changed |= s.state != before

        self.head_prev = list(inp["head"])
        self.look_end(look, adm, wants, maxes, voided, prio)
        pend = self.abort_pend | new_aborts
        abort = min(pend) if pend else None
        self.abort_pend = pend - {abort}
        self.scan = (self.scan + 1) % CONNS
        self.pulses = {"open": opened, "abort": abort, "irq": int(changed), **ev}


class Message:
    """A message as the accept unit holds it."""

    def __init__(self, desc, seq, length):
        self.desc = desc
        self.seq = seq
        self.len = length
        self.live = True

    def end(self):
        return (self.seq + self.len) & MASK


def pack(values, width):
    out = 0
    for i, v in enumerate(values):
        out |= (v & ((1 << width) - 1)) << (i * width)
    return out


def field(value, i, width):
    return (value >> (i * width)) & ((1 << width) - 1)


class Bench:
    def __init__(self, dut, cfg=None, seed=1):
        self.dut = dut
        self.cfg = cfg or Config()
        self.model = Model(self.cfg)
        self.rng = random.Random(seed)
        self.nxt = [0] * CONNS
        self.head = [0] * CONNS
        # acc_rewind_wait: a cancel has moved SND.NXT back and its rewind has not yet left
        self.wait = [False] * CONNS
        # Where the accept unit admits next (a position), the messages it holds by connection
        # and by index, and look-up requests and answers by cycle
        self.tail = [0] * CONNS
        self.rings = [{} for _ in range(CONNS)]
        self.descs = {}
        self.requests = {}
        self.answers = {}
        self.adm_run = 0
        self.cycle = 0
        self.last_seg = [-100] * CONNS
        self.counts = {}
        self.pending_open = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 3200, unit="ps").start())
        cfg = self.cfg
        dut.or_rto_init.value = cfg.rto_init
        dut.or_rto_max.value = cfg.rto_max
        dut.or_retry_limit.value = cfg.retry_limit
        dut.or_persist_time.value = cfg.persist
        dut.or_time_wait.value = cfg.time_wait
        dut.or_iss.value = pack(cfg.iss, 32)
        dut.or_mdesc_log2.value = pack(cfg.log2, 4)
        self.drive({})
        dut.rst_n.value = 0
        for _ in range(RESET_CYCLES):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def drive(self, inp):
        dut = self.dut
        dut.or_tick.value = inp.get("tick", 0)
        dut.acc_snd_nxt.value = pack(self.nxt, 32)
        dut.acc_head.value = pack(self.head, 11)
        dut.acc_rewind_wait.value = pack(inp.get("wait", [0] * CONNS), 1)
        cmd = inp.get("cmd")
        dut.or_cmd_valid.value = int(bool(cmd))
        dut.or_cmd.value = cmd["cmd"] if cmd else 0
        dut.or_cmd_conn.value = cmd["conn"] if cmd else 0
        rw = inp.get("rewind")
        dut.acc_rewind_valid.value = int(bool(rw))
        dut.acc_rewind_conn.value = rw["conn"] if rw else 0
        dut.acc_rewind_seq.value = rw["seq"] if rw else 0
        dut.acc_rewind_desc.value = rw["desc"] if rw else 0
        seg = inp.get("seg")
        dut.rcv_ev_valid.value = int(bool(seg))
        seg = seg or {}
        dut.rcv_ev_conn.value = seg.get("conn", 0)
        dut.rcv_ev_seq.value = seg.get("seq", 0)
        dut.rcv_ev_ack.value = seg.get("ack", 0)
        dut.rcv_ev_flags.value = seg.get("flags", 0)
        dut.rcv_ev_wnd.value = seg.get("wnd", 0)
        dut.rcv_ev_mss_valid.value = seg.get("mss_valid", 0)
        dut.rcv_ev_mss.value = seg.get("mss", 0)
        dut.rcv_ev_len.value = seg.get("len", 0)
        dut.rcv_ev_taken.value = seg.get("taken", 0)
        dut.rcv_ev_data.value = seg.get("data", 0)
        dut.rcv_ev_fin.value = seg.get("fin", 0)
        dut.rcv_ev_drop.value = seg.get("drop", 0)
        wupd = inp.get("wupd")
        dut.rcv_wnd_open.value = int(wupd is not None)
        dut.rcv_wnd_open_conn.value = wupd or 0
        tx = inp.get("tx")
        dut.sch_ev_valid.value = int(bool(tx))
        tx = tx or {}
        dut.sch_ev_conn.value = tx.get("conn", 0)
        dut.sch_ev_kind.value = tx.get("kind", 0)
        dut.sch_ev_seq.value = tx.get("seq", 0)
        dut.sch_ev_len.value = tx.get("len", 0)
        dut.sch_ev_desc.value = tx.get("desc", 0)
        dut.sch_ev_skip.value = tx.get("skip", 0)
        dut.sch_ev_jump.value = tx.get("jump", 0)
        dut.sch_ev_to.value = tx.get("to", 0)
        rj = inp.get("reject")
        dut.acc_reject_valid.value = int(rj is not None)
        dut.acc_reject_conn.value = rj or 0
        adm = inp.get("adm")
        dut.acc_adm_write.value = int(bool(adm))
        adm = adm or {}
        dut.acc_adm_conn.value = adm.get("conn", 0)
        dut.acc_adm_desc.value = adm.get("desc", 0)
        dut.acc_adm_seq.value = adm.get("seq", 0)
        dut.acc_adm_len.value = adm.get("len", 0)
        ans = inp.get("look_answer")
        dut.acc_look_valid.value = int(bool(ans))
        dut.acc_look_found.value = int(bool(ans and ans["found"]))
        dut.acc_look_desc.value = ans["desc"] if ans else 0
        fe = inp.get("end")
        dut.otx_end_valid.value = int(bool(fe))
        fe = fe or {}
        dut.otx_end_conn.value = fe.get("conn", 0)
        dut.otx_end_kind.value = fe.get("kind", 0)
        dut.otx_end_desc.value = fe.get("desc", 0) & INDEX
        dut.otx_end_seq.value = fe.get("seq", 0)
        dut.otx_end_poison.value = fe.get("poison", 0)

    async def step(self, inp=None):
        """Drive one cycle of events, apply them to the model and compare every output."""
        inp = dict(inp or {})
        inp["tick"] = int(self.cycle % self.cfg.tick == self.cfg.tick - 1)
        for c, value in inp.pop("set_nxt", {}).items():
            self.nxt[c] = value & MASK
        # A rewind of a directed test moves SND.NXT and the tail with it, and one of the
        # random mix reaches the unit after SND.NXT moved
        rw = inp.get("rewind")
        if rw and not rw.get("nxt_moved"):
            self.nxt[rw["conn"]] = rw["seq"]
            self.tail[rw["conn"]] = rw["desc"]
        adm = inp.get("adm")
        if adm:
            self.admit(inp, adm)
        self.adm_run = self.adm_run + 1 if adm else 0
        inp["nxt"] = list(self.nxt)
        inp["head"] = list(self.head)
        inp["wait"] = [int(w) for w in self.wait]
        # The accept unit answers a request three cycles after it, from the descriptors as
        # they stand after the events of the request's cycle, which is the state we drive now
        req = self.requests.pop(self.cycle - 1, None)
        if req is not None:
            found = self.search(req["conn"], req["desc"])
            self.answers[self.cycle - 1 + LOOK_LAT] = {"found": found is not None,
                                                       "desc": found or 0}
        inp["look_answer"] = self.answers.pop(self.cycle, None)
        if inp.get("seg"):
            self.last_seg[inp["seg"]["conn"]] = self.cycle
        self.drive(inp)
        await RisingEdge(self.dut.clk)
        self.history = (getattr(self, "history", []) + [inp])[-6:]
        self.model.step(inp)
        if self.model.look_req is not None:
            self.requests[self.cycle + 1] = dict(self.model.look_req)
        for c, s in enumerate(self.model.conns):
            if s.state != CLOSED and not le(s.una, s.ptr):
                for h in self.history:
                    print({k: v for k, v in h.items() if k not in ("nxt", "head", "wait")},
                          h["nxt"][c])
                raise AssertionError(f"una after ptr on {c}")
        self.cycle += 1
        await ReadOnly()
        self.compare()
        for name, value in self.model.pulses.items():
            if value:
                self.counts[name] = self.counts.get(name, 0) + 1
        if self.model.pulses["open"] is not None:
            self.pending_open.append(self.model.pulses["open"])
        await FallingEdge(self.dut.clk)
        # The accept unit sets SND.NXT = ISS + 1 on the open pulse, and admits at the head
        for c in self.pending_open:
            self.nxt[c] = (self.cfg.iss[c] + 1) & MASK
            self.tail[c] = self.head[c]
        self.pending_open = []

    def admit(self, inp, adm):
        """Fill in an admission: at the ring tail and SND.NXT unless given. SND.NXT moves in
        the admission's cycle, as acc_snd_nxt does."""
        c = adm["conn"]
        adm = dict(adm)
        if adm.get("desc") is None:
            adm["desc"] = self.tail[c]
        if adm.get("seq") is None:
            adm["seq"] = self.nxt[c]
        if not adm.pop("nxt_kept", False):
            self.nxt[c] = (adm["seq"] + adm["len"]) & MASK
            self.tail[c] = self.model.ring_next(c, adm["desc"])
        message = Message(adm["desc"], adm["seq"], adm["len"])
        self.rings[c][adm["desc"] & INDEX] = message
        self.descs[adm["desc"] & INDEX] = message
        inp["adm"] = adm
        self.last_adm = adm

    def free(self, c, desc):
        """The walker takes the report of a descriptor and frees it."""
        m = self.rings[c].pop(desc & INDEX)
        if self.descs.get(desc & INDEX) is m:
            del self.descs[desc & INDEX]

    def size(self, c):
        return 1 << min(self.cfg.log2[c], 10)

    def dist(self, c, a, b):
        """Steps from position a to position b around the connection's ring."""
        size = self.size(c)
        def offset(pos):
            return ((pos >> 10) & 1) * size + (pos & (size - 1))
        return (offset(b) - offset(a)) % (2 * size)

    def search(self, c, start):
        """The accept unit's look-up: the first live descriptor from start on and before the
        ring tail, or None."""
        pos = start
        for _ in range(min(self.dist(c, start, self.tail[c]), self.size(c))):
            m = self.rings[c].get(pos & INDEX)
            if m is not None and m.live:
                return pos
            pos = self.model.ring_next(c, pos)
        return None

    def compare(self):
        dut = self.dut
        vectors = {
            "con_state": (4, "state"), "con_snd_una": (32, "una"), "con_snd_ptr": (32, "ptr"),
            "con_snd_max": (32, "max"), "con_snd_wnd": (16, "wnd"), "con_ptr_desc": (11, "pdesc"),
            "con_rcv_nxt": (32, "rnxt"), "con_irs": (32, "irs"), "con_peer_mss": (16, "mss"),
            "con_fin_seq": (32, "fseq"), "con_rto": (16, "rto"), "con_retries": (4, "retries"),
            "con_timer": (16, "tcount"),
        }
        for port, (width, name) in vectors.items():
            value = int(getattr(dut, port).value)
            for c in range(CONNS):
                got = field(value, c, width)
                want = getattr(self.model.conns[c], name)
                assert got == want, f"cycle {self.cycle}: {port}[{c}] is {got:#x}, model {want:#x}"
        limits = int(dut.con_send_limit.value)
        for c in range(CONNS):
            assert field(limits, c, 11) == self.model.conns[c].limit(), f"send limit of {c}"
        for name in DUES:
            value = int(getattr(dut, f"con_due_{name}").value)
            for c in range(CONNS):
                want = int(self.model.conns[c].due[name])
                assert (value >> c) & 1 == want, \
                    f"cycle {self.cycle}: con_due_{name}[{c}] is {(value >> c) & 1}, model {want}"
        p = self.model.pulses
        checks = [
            ("con_open_valid", int(p["open"] is not None)),
            ("con_abort_valid", int(p["abort"] is not None)),
            ("con_ev_aborts", int(p["abort"] is not None)),
            ("con_ev_rto", p["rto"]), ("con_ev_fast_retransmit", p["fast"]),
            ("con_ev_rst_drop", p["rst_drop"]), ("con_ev_syn_drop", p["syn_drop"]),
            ("con_ev_ack_unsent", p["ack_unsent"]), ("con_ev_dup_acks", p["dup_acks"]),
            ("con_irq_state", p["irq"]),
        ]
        for port, want in checks:
            got = int(getattr(dut, port).value)
            assert got == want, f"cycle {self.cycle}: {port} is {got}, model {want}"
        if p["open"] is not None:
            assert int(dut.con_open_conn.value) == p["open"]
        if p["abort"] is not None:
            assert int(dut.con_abort_conn.value) == p["abort"]

        # The timer kind and the length of the message at SND.MAX, inside the unit
        kinds = int(dut.cn_tmr_kind.value)
        known = int(dut.cn_rest_known.value)
        rests = int(dut.cn_rest_len.value)
        mdescs = int(dut.cn_max_desc.value)
        for c, s in enumerate(self.model.conns):
            got = (field(kinds, c, 2), (known >> c) & 1, field(rests, c, 11),
                   field(mdescs, c, 11))
            want = (s.tkind, int(s.known), s.rest if s.known else got[2], s.mdesc)
            assert got == want, (f"cycle {self.cycle}: connection {c} timer kind, length known, "
                                 f"length, MAX.DESC {got}, model {want}")
        # The look-up's request, held answer, queue and read in flight
        m = self.model
        got = (int(dut.con_look_valid.value), int(dut.con_look_conn.value),
               int(dut.con_look_desc.value), int(dut.look_hold_valid.value),
               int(dut.look_queue_used.value), int(dut.look_read_valid.value),
               int(dut.look_read_conn.value))
        want = ((1, m.look_req["conn"], m.look_req["desc"]) if m.look_req else (0,) + got[1:3]) + \
            (int(m.look_hold is not None), (1 << len(m.look_queue)) - 1) + \
            ((1, m.look_read["conn"]) if m.look_read else (0, got[6]))
        assert got == want, f"cycle {self.cycle}: look-up request, hold, queue and read {got}, " \
            f"model {want}"

    def conn(self, c):
        return self.model.conns[c]

    def set_rto(self, rto_init, rto_max):
        """Register writes of RTO_INIT and RTO_MAX."""
        self.cfg.rto_init = rto_init
        self.cfg.rto_max = rto_max
        self.dut.or_rto_init.value = rto_init
        self.dut.or_rto_max.value = rto_max

    # Stimulus helpers

    def syn_ack(self, c, irs=0x5000_0000, wnd=4000, mss=None, ack=None):
        s = self.conn(c)
        return {"conn": c, "seq": irs, "ack": (s.una + 1) & MASK if ack is None else ack,
                "flags": F_SYN | F_ACK, "wnd": wnd, "mss_valid": int(mss is not None),
                "mss": mss or 0, "len": 0, "taken": 0, "data": 0, "fin": 0, "drop": 0}

    def segment(self, c, ack=None, wnd=None, length=0, taken=0, data=0, fin=False, flags=F_ACK,
                seq=None):
        s = self.conn(c)
        ack = s.una if ack is None else ack & MASK
        drop = bool(flags & (F_RST | F_SYN)) or lt(s.max, ack)
        if fin:
            flags |= F_FIN
        return {"conn": c, "seq": s.rnxt if seq is None else seq, "ack": ack, "flags": flags,
                "wnd": s.wnd if wnd is None else wnd, "mss_valid": 0, "mss": 0, "len": length,
                "taken": taken, "data": data, "fin": int(fin), "drop": int(drop)}

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def open(self, c, wnd=4000, mss=None):
        """OPEN, send the SYN and take the SYN-ACK."""
        await self.step({"cmd": {"cmd": CMD_OPEN, "conn": c}})
        assert self.conn(c).state == SYN_SENT and self.conn(c).due["syn"]
        await self.step()
        await self.step({"tx": {"conn": c, "kind": K_SYN, "seq": self.conn(c).una, "len": 0,
                                "desc": 0, "skip": 0}})
        await self.step({"seg": self.syn_ack(c, wnd=wnd, mss=mss)})
        assert self.conn(c).state == ESTABLISHED

    async def send(self, c, length):
        """Admit a message and, in the same cycle, send from SND.PTR at PTR.DESC. Without a
        backlog the message is admitted at PTR.DESC, so the two are one."""
        s = self.conn(c)
        seq = s.ptr
        desc = s.pdesc if s.ptr == self.nxt[c] else None
        await self.step({"adm": {"conn": c, "len": length, "desc": desc},
                         "tx": {"conn": c, "kind": K_DATA, "seq": seq, "len": length,
                                "desc": s.pdesc, "skip": 0}})
        return seq

    async def step_with_admission(self, c, length, inp):
        """One cycle with an admission on c beside other events, and the admission's fields."""
        await self.step({**inp, "adm": {"conn": c, "len": length}})
        return self.last_adm

    async def admit_one(self, c, length, **more):
        """One cycle with an admission on c, and its fields."""
        await self.step({"adm": {"conn": c, "len": length, **more}})
        return self.last_adm


# Directed tests

@cocotb.test()
async def open_handshake(dut):
    """OPEN sends a SYN, the SYN-ACK establishes with the peer's MSS and owes an ACK."""
    b = Bench(dut)
    await b.start()
    b.head[3] = 0x0C5
    await b.open(3, wnd=1000, mss=900)
    s = b.conn(3)
    iss = b.cfg.iss[3]
    assert s.una == (iss + 1) & MASK and s.ptr == s.una and s.max == s.una
    assert s.irs == 0x5000_0000 and s.rnxt == 0x5000_0001 and s.mss == 900
    assert s.limit() == 900 and s.due["ack"] and s.pdesc == 0x0C5
    assert b.counts.get("open") == 1 and b.counts.get("irq", 0) >= 2
    await b.step({"tx": {"conn": 3, "kind": K_ACK, "seq": s.ptr, "len": 0, "desc": 0,
                         "skip": 0}})
    assert not b.conn(3).due["ack"]
    # Without an MSS option the peer MSS is 536
    await b.open(4)
    assert b.conn(4).limit() == 536
    await b.idle(40)


@cocotb.test()
async def syn_sent_drops(dut):
    """In SYN_SENT a wrong acknowledgement, a SYN without ACK and an RST are dropped."""
    b = Bench(dut)
    await b.start()
    await b.step({"cmd": {"cmd": CMD_OPEN, "conn": 0}})
    await b.step({"seg": b.syn_ack(0, ack=b.conn(0).una + 5)})
    assert b.counts.get("syn_drop") == 1
    seg = b.syn_ack(0)
    seg["flags"] = F_SYN
    await b.idle(4)
    await b.step({"seg": seg})
    seg = b.syn_ack(0)
    seg["flags"] = F_RST | F_ACK
    await b.idle(4)
    await b.step({"seg": seg})
    assert b.counts.get("syn_drop") == 2 and b.counts.get("rst_drop") == 1
    assert b.conn(0).state == SYN_SENT
    await b.idle(10)


@cocotb.test()
async def retransmission_and_retry_limit(dut):
    """Timeouts go back to SND.UNA and double the timeout, and the retry limit aborts."""
    cfg = Config(tick=2, rto_init=2, rto_max=5, retry_limit=3)
    b = Bench(dut, cfg)
    await b.start()
    b.head[1] = 0x40
    await b.open(1)
    await b.send(1, 100)
    await b.send(1, 50)
    s = b.conn(1)
    assert s.ptr == (s.una + 150) & MASK
    rtos = []
    for _ in range(400):
        await b.step()
        if b.model.pulses["rto"]:
            rtos.append(s.rto)
            assert s.ptr == s.una and s.pdesc == 0x40
        if b.model.pulses["abort"] is not None:
            break
    assert rtos == [4, 5, 5], rtos
    assert s.state == CLOSED and s.due["rst"]
    await b.step({"tx": {"conn": 1, "kind": K_RST, "seq": s.max, "len": 0, "desc": 0,
                         "skip": 0}})
    assert not b.conn(1).due["rst"]
    await b.idle(10)


@cocotb.test()
async def ack_restarts_timer(dut):
    """A new acknowledgement resets the timeout and retries and frees the window."""
    cfg = Config(tick=2, rto_init=3, rto_max=20, retry_limit=5)
    b = Bench(dut, cfg)
    await b.start()
    await b.open(2)
    base = b.conn(2).una
    await b.send(2, 40)
    await b.send(2, 40)
    while not b.counts.get("rto"):
        await b.step()
    assert b.conn(2).retries == 1 and b.conn(2).rto == 6
    await b.idle(3)
    await b.step({"seg": b.segment(2, ack=base + 40, wnd=3000)})
    s = b.conn(2)
    assert s.una == (base + 40) & MASK and s.retries == 0 and s.rto == 3 and s.wnd == 3000
    assert s.ptr == s.una
    await b.idle(3)
    # Acknowledging everything stops the timer
    await b.step({"seg": b.segment(2, ack=base + 80)})
    await b.idle(30)
    assert b.counts.get("rto") == 1


@cocotb.test()
async def fast_retransmit(dut):
    """The third duplicate acknowledgement goes back once without doubling."""
    b = Bench(dut, Config(tick=50, rto_init=100, rto_max=200))
    await b.start()
    b.head[5] = 0x155
    await b.open(5)
    for _ in range(4):
        await b.send(5, 20)
    for i in range(5):
        await b.idle(4)
        await b.step({"seg": b.segment(5)})
        assert b.counts.get("dup_acks") == i + 1
    assert b.counts.get("fast") == 1
    s = b.conn(5)
    assert s.ptr == s.una and s.pdesc == 0x155 and s.rto == 100
    # A window change is not a duplicate and starts the count again
    await b.idle(4)
    await b.step({"seg": b.segment(5, wnd=s.wnd + 1)})
    assert s.dup == 0
    await b.idle(10)


@cocotb.test()
async def active_close(dut):
    """CLOSE, FIN, its acknowledgement, the peer's FIN, TIME_WAIT and CLOSED."""
    cfg = Config(tick=2, time_wait=4)
    b = Bench(dut, cfg)
    await b.start()
    await b.open(7)
    await b.send(7, 30)
    await b.step({"cmd": {"cmd": CMD_CLOSE, "conn": 7}})
    s = b.conn(7)
    assert s.state == FIN_WAIT_1 and s.due["fin"]
    await b.step({"seg": b.segment(7, ack=s.max)})
    await b.step({"tx": {"conn": 7, "kind": K_FIN, "seq": b.nxt[7], "len": 0, "desc": 0,
                         "skip": 0}})
    assert s.fseq == b.nxt[7] and s.max == (b.nxt[7] + 1) & MASK and not s.due["fin"]
    await b.idle(3)
    await b.step({"seg": b.segment(7, ack=s.max)})
    assert s.state == FIN_WAIT_2
    await b.idle(3)
    await b.step({"seg": b.segment(7, length=0, fin=True)})
    assert s.state == TIME_WAIT and s.due["ack"]
    cycles = 0
    while s.state == TIME_WAIT:
        await b.step()
        cycles += 1
        assert cycles < 200
    assert s.state == CLOSED
    assert 4 * 2 <= cycles <= 5 * 2 + 16, cycles
    await b.idle(5)


@cocotb.test()
async def passive_close(dut):
    """The peer's FIN first, then CLOSE, LAST_ACK and CLOSED on our FIN's acknowledgement."""
    b = Bench(dut)
    await b.start()
    await b.open(9)
    await b.idle(3)
    await b.step({"seg": b.segment(9, length=12, taken=12, data=1, fin=True)})
    s = b.conn(9)
    assert s.state == CLOSE_WAIT and s.rnxt == 0x5000_0001 + 13
    await b.step({"cmd": {"cmd": CMD_CLOSE, "conn": 9}})
    assert s.state == LAST_ACK
    await b.step({"tx": {"conn": 9, "kind": K_FIN, "seq": b.nxt[9], "len": 0, "desc": 0,
                         "skip": 0}})
    await b.idle(3)
    await b.step({"seg": b.segment(9, ack=s.max, seq=s.rnxt)})
    assert s.state == CLOSED and not any(s.due.values())
    await b.idle(5)


@cocotb.test()
async def simultaneous_close(dut):
    """FIN_WAIT_1 with the peer's FIN goes to CLOSING, or to TIME_WAIT when it also acks."""
    b = Bench(dut)
    await b.start()
    for c in (10, 11):
        await b.open(c)
        await b.step({"cmd": {"cmd": CMD_CLOSE, "conn": c}})
        await b.step({"tx": {"conn": c, "kind": K_FIN, "seq": b.nxt[c], "len": 0, "desc": 0,
                             "skip": 0}})
    await b.step({"seg": b.segment(10, fin=True)})
    assert b.conn(10).state == CLOSING
    await b.step({"seg": b.segment(11, ack=b.conn(11).max, fin=True)})
    assert b.conn(11).state == TIME_WAIT
    await b.idle(3)
    await b.step({"seg": b.segment(10, ack=b.conn(10).max)})
    assert b.conn(10).state == TIME_WAIT
    await b.idle(5)


@cocotb.test()
async def rst_and_abort(dut):
    """An RST at RCV.NXT aborts without an RST, others are dropped, and ABORT sends one."""
    b = Bench(dut)
    await b.start()
    await b.open(12)
    await b.open(13)
    s = b.conn(12)
    await b.step({"seg": b.segment(12, flags=F_RST | F_ACK, seq=s.rnxt + 1)})
    assert s.state == ESTABLISHED and b.counts.get("rst_drop") == 1
    await b.idle(3)
    await b.step({"seg": b.segment(12, flags=F_RST | F_ACK),
                  "cmd": {"cmd": CMD_ABORT, "conn": 13}})
    assert s.state == CLOSED and not s.due["rst"]
    assert b.conn(13).state == CLOSED and b.conn(13).due["rst"]
    await b.step()
    assert b.counts.get("abort") == 2
    await b.idle(3)
    # ABORT on a connection aborted by an RST in the same cycle changes nothing more
    await b.open(12)
    await b.idle(3)
    await b.step({"seg": b.segment(12, flags=F_RST | F_ACK),
                  "cmd": {"cmd": CMD_ABORT, "conn": 12}})
    assert not b.conn(12).due["rst"]
    await b.idle(5)


@cocotb.test()
async def rewind_and_poisoned_end(dut):
    """A rewind brings SND.PTR and SND.MAX back, and an underrun resends from its message."""
    b = Bench(dut, Config(tick=100, rto_init=100, rto_max=100))
    await b.start()
    await b.open(6)
    s = b.conn(6)
    d1 = s.pdesc
    first = await b.send(6, 16)
    d2 = s.pdesc
    second = await b.send(6, 16)
    await b.send(6, 16)
    await b.step({"rewind": {"conn": 6, "seq": second, "desc": 0x1AB}})
    assert s.ptr == second and s.max == second and s.pdesc == 0x1AB
    # A frame event of a removed message, met by its rewind, changes nothing
    b.nxt[6] = (second + 16) & MASK
    await b.step({"rewind": {"conn": 6, "seq": second, "desc": 0x1AC},
                  "tx": {"conn": 6, "kind": K_DATA, "seq": second, "len": 16, "desc": d2,
                         "skip": 0}})
    assert s.ptr == second and s.pdesc == 0x1AC
    await b.step({"end": {"conn": 6, "kind": K_DATA, "desc": d1, "seq": first,
                          "poison": P_UNDERRUN}})
    assert s.ptr == first and s.pdesc == d1
    # A cancel poison does not rewind
    await b.send(6, 16)
    await b.step({"end": {"conn": 6, "kind": K_DATA, "desc": d1, "seq": first,
                          "poison": P_CANCEL}})
    assert s.ptr != first
    await b.idle(5)


@cocotb.test()
async def frame_event_rules(dut):
    """SND.PTR moves only forward, SND.MAX follows every frame, a rewind drops a frame."""
    b = Bench(dut, Config(tick=100, rto_init=100, rto_max=100))
    await b.start()
    await b.open(9)
    s = b.conn(9)
    first = await b.send(9, 40)
    await b.send(9, 40)
    # A frame of the message at PTR.DESC that ends before SND.PTR leaves it in place
    ptr, pdesc = s.ptr, s.pdesc
    await b.step({"tx": {"conn": 9, "kind": K_RESEND, "seq": first, "len": 10,
                         "desc": pdesc, "skip": 0}})
    assert s.ptr == ptr and s.pdesc == b.model.ring_next(9, pdesc)
    # A frame of another descriptor still moves SND.MAX
    await b.admit_one(9, 100)
    await b.step({"tx": {"conn": 9, "kind": K_DATA, "seq": ptr, "len": 60,
                         "desc": 0x3FF, "skip": 0}})
    assert s.ptr == ptr and s.max == (ptr + 60) & MASK
    # A rewind to the frame's start drops the frame even when PTR.DESC names it
    await b.idle(2)
    await b.step({"seg": b.segment(9, length=10, taken=10, data=1)})
    assert s.due["ack"]
    await b.step({"rewind": {"conn": 9, "seq": ptr, "desc": 0x2A5},
                  "tx": {"conn": 9, "kind": K_DATA, "seq": ptr, "len": 30, "desc": 0x2A5,
                         "skip": 0}})
    assert s.ptr == ptr and s.max == ptr and s.pdesc == 0x2A5 and s.due["ack"]
    # A frame that starts before the rewind point still counts
    b.nxt[9] = (ptr + 60) & MASK
    await b.step({"rewind": {"conn": 9, "seq": (ptr + 30) & MASK, "desc": 0x2A7},
                  "tx": {"conn": 9, "kind": K_DATA, "seq": ptr, "len": 30, "desc": 0x2A5,
                         "skip": 0}})
    assert s.ptr == (ptr + 30) & MASK and s.max == s.ptr and s.pdesc == 0x2A6
    assert not s.due["ack"]
    await b.idle(5)


@cocotb.test()
async def head_passes_ptr_desc(dut):
    """PTR.DESC left behind by the walker's head is taken as the head."""
    b = Bench(dut, Config(tick=100, rto_init=100, rto_max=100))
    await b.start()
    b.head[10] = 0x100
    await b.open(10)
    s = b.conn(10)
    assert s.pdesc == 0x100
    # The head stepping off PTR.DESC takes it along
    b.head[10] = 0x101
    await b.step()
    assert s.pdesc == 0x101
    # A head that moves while PTR.DESC is elsewhere leaves it alone
    await b.step({"tx": {"conn": 10, "kind": K_NONE, "seq": 0, "len": 0, "desc": 0x101,
                         "skip": 1}})
    assert s.pdesc == 0x102
    b.head[10] = 0x102
    await b.step()
    assert s.pdesc == 0x102
    await b.step()
    # A skip of the freed index then names an old descriptor and changes nothing
    b.head[10] = 0x103
    await b.step({"tx": {"conn": 10, "kind": K_NONE, "seq": 0, "len": 0, "desc": 0x102,
                         "skip": 1}})
    assert s.pdesc == 0x103
    await b.idle(5)


@cocotb.test()
async def timer_bound_when_busy(dut):
    """With a tick every cycle, an expiry that always meets an event is still taken in time."""
    b = Bench(dut, Config(tick=1, rto_init=5, rto_max=40, retry_limit=8))
    await b.start()
    await b.open(5)
    s = b.conn(5)
    await b.send(5, 20)
    expired_at = None
    latencies = []
    for _ in range(600):
        inp = {}
        if b.model.scan == 5:
            inp["tx"] = {"conn": 5, "kind": K_NONE, "seq": 0, "len": 0, "desc": 0x3FF,
                         "skip": 1}
        await b.step(inp)
        if s.texp and expired_at is None:
            expired_at = b.cycle
        if b.model.pulses["rto"]:
            assert expired_at is not None
            latencies.append(b.cycle - expired_at)
            expired_at = None
    assert len(latencies) >= 3, latencies
    assert max(latencies) <= 40 and min(latencies) > 16, latencies
    await b.idle(5)


@cocotb.test()
async def persist_probe(dut):
    """A message waiting with nothing in flight arms the persist timer, which owes a probe."""
    b = Bench(dut, Config(tick=2, persist=3))
    await b.start()
    await b.open(14, wnd=0)
    await b.admit_one(14, 50)
    probes = 0
    for _ in range(150):
        await b.step()
        if b.conn(14).due["probe"]:
            probes += 1
            await b.step({"tx": {"conn": 14, "kind": K_PROBE, "seq": b.nxt[14] - 1, "len": 0,
                                 "desc": 0, "skip": 0}})
    assert probes >= 3
    await b.idle(5)


@cocotb.test()
async def skips_and_ring_wrap(dut):
    """Skips step PTR.DESC around its ring, flipping the wrap bit at the region's end, and
    only when they name it."""
    cfg = Config()
    cfg.log2 = [2] * CONNS
    b = Bench(dut, cfg)
    await b.start()
    b.head[8] = 0x20E
    await b.open(8)
    s = b.conn(8)
    assert s.pdesc == 0x20E
    for want in (0x20F, 0x60C, 0x60D):
        await b.step({"tx": {"conn": 8, "kind": K_NONE, "seq": 0, "len": 0, "desc": s.pdesc,
                             "skip": 1}})
        assert s.pdesc == want
    # The same index with the other wrap bit is another position
    for other in (0x3FF, 0x20D):
        await b.step({"tx": {"conn": 8, "kind": K_NONE, "seq": 0, "len": 0, "desc": other,
                             "skip": 1}})
        assert s.pdesc == 0x60D
    await b.idle(5)


def jump(c, desc, to):
    """A skip of desc that takes PTR.DESC to the position to."""
    return {"conn": c, "kind": K_NONE, "seq": 0, "len": 0, "desc": desc, "skip": 1, "jump": 1,
            "to": to}


@cocotb.test()
async def jump_skip_moves_ptr_desc(dut):
    """A jump skip takes PTR.DESC to sch_ev_to, across the ring's end too, when PTR.DESC lies
    in the run from sch_ev_desc up to sch_ev_to. A frame event and a plain skip leave
    sch_ev_to unread, and a jump whose run PTR.DESC is not in changes nothing."""
    cfg = Config(tick=100, rto_init=100, rto_max=100)
    cfg.log2 = [4] * CONNS
    b = Bench(dut, cfg)
    await b.start()
    b.head[3] = 0x10C
    await b.open(3)
    s = b.conn(3)
    assert s.pdesc == 0x10C

    # Data frame with the jump fields set
    seq = s.ptr
    await b.step({"adm": {"conn": 3, "len": 20, "desc": s.pdesc},
                  "tx": {"conn": 3, "kind": K_DATA, "seq": seq, "len": 20, "desc": 0x10C,
                         "skip": 0, "jump": 1, "to": 0x508}})
    assert s.pdesc == 0x10D and s.ptr == (seq + 20) & MASK

    # Jump over the ring's end
    await b.step({"tx": jump(3, 0x10D, 0x503)})
    assert s.pdesc == 0x503 and b.model.stats["jump"] == 1

    # Plain skip with a target
    await b.step({"tx": {"conn": 3, "kind": K_NONE, "seq": 0, "len": 0, "desc": 0x503,
                         "skip": 1, "jump": 0, "to": 0x10E}})
    assert s.pdesc == 0x504

    # PTR.DESC before the passed run, at its end, and past it
    for other, to in ((0x505, 0x509), (0x500, 0x504), (0x104, 0x503)):
        await b.step({"tx": jump(3, other, to)})
        assert s.pdesc == 0x504
    assert b.model.stats["jump"] == 1

    # PTR.DESC moved into the run, as when the walker frees its first descriptors
    await b.step({"tx": jump(3, 0x502, 0x507)})
    assert s.pdesc == 0x507
    await b.idle(5)
    assert s.pdesc == 0x507 and b.model.stats["jump"] == 2


@cocotb.test()
async def jump_in_small_region(dut):
    """In a region of fewer than 8 descriptors a jump lands only while PTR.DESC is still
    the position it names, since a lap of positions there is shorter than the walker's
    frees during a look-up."""
    cfg = Config()
    cfg.log2 = [2] * CONNS
    b = Bench(dut, cfg)
    await b.start()
    b.head[4] = 0x110
    await b.open(4)
    s = b.conn(4)
    assert s.pdesc == 0x110

    # PTR.DESC inside the run but not at its start
    await b.step({"tx": jump(4, 0x513, 0x112)})
    assert s.pdesc == 0x110 and b.model.stats["jump"] == 0

    # PTR.DESC at the run's start
    await b.step({"tx": jump(4, 0x110, 0x112)})
    assert s.pdesc == 0x112 and b.model.stats["jump"] == 1
    await b.idle(5)


@cocotb.test()
async def stale_jump_changes_nothing(dut):
    """A jump skip of the position PTR.DESC held still lands when the walker frees that
    descriptor in the same cycle, and is dropped when a rewind moves PTR.DESC to the tail or
    a fast retransmit goes back behind the run."""
    b = Bench(dut, Config(tick=50, rto_init=100, rto_max=200))
    await b.start()

    # Walker frees the descriptor at PTR.DESC
    b.head[10] = 0x100
    await b.open(10)
    s = b.conn(10)
    assert s.pdesc == 0x100
    b.head[10] = 0x101
    await b.step({"tx": jump(10, 0x100, 0x105)})
    assert s.pdesc == 0x105

    # Rewind to the first message at SND.PTR
    b.head[6] = 0x200
    await b.open(6)
    s = b.conn(6)
    await b.send(6, 100)
    second = await b.admit_one(6, 50)
    third = await b.admit_one(6, 50)
    assert s.pdesc == second["desc"] == 0x201 and third["desc"] == 0x202
    for m in (second, third):
        b.rings[6][m["desc"] & INDEX].live = False
    b.nxt[6] = second["seq"]
    await b.step({"rewind": {"conn": 6, "seq": second["seq"], "desc": 0x203, "nxt_moved": True},
                  "tx": jump(6, 0x201, 0x202)})
    assert s.pdesc == 0x203 and s.ptr == second["seq"]

    # Third duplicate acknowledgement
    b.head[5] = 0x155
    await b.open(5)
    s = b.conn(5)
    for _ in range(2):
        await b.send(5, 20)
    assert s.pdesc == 0x157
    for _ in range(2):
        await b.idle(4)
        await b.step({"seg": b.segment(5)})
    await b.idle(4)
    await b.step({"seg": b.segment(5), "tx": jump(5, 0x157, 0x159)})
    assert b.counts.get("fast") == 1 and s.pdesc == 0x155

    # The next jump names the head and is taken
    await b.step({"tx": jump(5, 0x155, 0x156)})
    assert s.pdesc == 0x156
    assert b.model.stats["jump"] == 2
    await b.idle(5)


@cocotb.test()
async def ack_meets_timeout(dut):
    """An acknowledgement in the cycle of a retransmission timeout restarts the timer."""
    b = Bench(dut, Config(tick=2, rto_init=3, rto_max=24))
    await b.start()
    await b.open(11)
    base = b.conn(11).una
    await b.send(11, 30)
    await b.send(11, 30)
    s = b.conn(11)
    while not (s.texp and b.model.scan == 11):
        await b.step()
    assert b.cycle - b.last_seg[11] >= 4
    await b.step({"seg": b.segment(11, ack=base + 30)})
    assert not b.counts.get("rto") and s.retries == 0 and s.ptr == (base + 60) & MASK
    await b.step()
    assert s.tcount == 3 and not s.texp
    await b.idle(5)


@cocotb.test()
async def owed_ack_meets_frame(dut):
    """A frame event does not clear an acknowledgement owed by a segment of the same cycle."""
    b = Bench(dut)
    await b.start()
    await b.open(15)
    await b.idle(3)
    s = b.conn(15)
    await b.step({"seg": b.segment(15, length=20, taken=20, data=1),
                  "tx": {"conn": 15, "kind": K_ACK, "seq": s.ptr, "len": 0, "desc": 0,
                         "skip": 0}})
    assert s.due["ack"]
    await b.step({"tx": {"conn": 15, "kind": K_ACK, "seq": s.ptr, "len": 0, "desc": 0,
                         "skip": 0}})
    assert not s.due["ack"]
    # Out-of-order data owes a duplicate acknowledgement, which a data frame leaves owed
    await b.idle(3)
    await b.admit_one(15, 10)
    await b.step({"seg": b.segment(15, length=20, data=2, seq=s.rnxt + 100)})
    assert s.due["dupack"]
    await b.step({"tx": {"conn": 15, "kind": K_DATA, "seq": s.ptr, "len": 10, "desc": s.pdesc,
                         "skip": 0}})
    assert s.due["dupack"]
    await b.idle(5)


@cocotb.test()
async def poisoned_frame_settles_nothing(dut):
    """An acknowledgement or window update settled by a frame that leaves poisoned is owed
    again at its end."""
    b = Bench(dut, Config(tick=100, rto_init=100, rto_max=100))
    await b.start()
    await b.open(4)
    await b.step({"tx": {"conn": 4, "kind": K_ACK, "seq": b.conn(4).ptr, "len": 0, "desc": 0,
                         "skip": 0}})
    s = b.conn(4)
    assert not s.due["ack"]
    # Data in order owes an acknowledgement, and a speculative frame carries it
    await b.idle(3)
    await b.step({"seg": b.segment(4, length=10, taken=10, data=1)})
    assert s.due["ack"]
    await b.send(4, 40)
    assert not s.due["ack"]
    await b.idle(20)
    assert not s.due["ack"]
    await b.step({"end": {"conn": 4, "kind": K_DATA, "desc": 0, "seq": s.una,
                          "poison": P_CANCEL}})
    assert s.due["ack"] and not s.due["wupd"]
    await b.step({"tx": {"conn": 4, "kind": K_ACK, "seq": s.ptr, "len": 0, "desc": 0,
                         "skip": 0}})
    assert not s.due["ack"]
    # A window update, and an end of the same frame that comes good
    await b.step({"wupd": 4})
    assert s.due["wupd"]
    first_desc = s.pdesc
    first = await b.send(4, 40)
    await b.idle(5)
    await b.step({"end": {"conn": 4, "kind": K_DATA, "desc": first_desc, "seq": first,
                          "poison": P_UNDERRUN}})
    assert s.due["wupd"] and not s.due["ack"]
    await b.step({"tx": {"conn": 4, "kind": K_ACK, "seq": s.ptr, "len": 0, "desc": 0,
                         "skip": 0}})
    await b.step({"wupd": 4})
    await b.send(4, 40)
    await b.step({"end": {"conn": 4, "kind": K_DATA, "desc": 0, "seq": first, "poison": P_NONE}})
    assert not s.due["wupd"]
    # The frame's record goes with its end, so a second poisoned end owes nothing
    await b.step({"end": {"conn": 4, "kind": K_DATA, "desc": 0, "seq": first,
                          "poison": P_CANCEL}})
    assert not s.due["ack"] and not s.due["wupd"]
    # A frame that owed nothing when it was chosen owes nothing at its poisoned end
    await b.send(4, 40)
    await b.step({"end": {"conn": 4, "kind": K_DATA, "desc": 0, "seq": first,
                          "poison": P_CANCEL}})
    assert not s.due["ack"]
    await b.idle(5)


@cocotb.test()
async def gate_reject_owes_ack(dut):
    """A gate reject of a frame owes an acknowledgement on that frame's connection."""
    b = Bench(dut, Config(tick=100, rto_init=100, rto_max=100))
    await b.start()
    await b.open(6)
    await b.step({"tx": {"conn": 6, "kind": K_ACK, "seq": b.conn(6).ptr, "len": 0, "desc": 0,
                         "skip": 0}})
    assert not b.conn(6).due["ack"]
    await b.step({"reject": 6})
    assert b.conn(6).due["ack"]
    assert not any(b.conn(c).due["ack"] for c in range(CONNS) if c != 6)
    # Not on a connection that is not synchronized
    await b.step({"cmd": {"cmd": CMD_OPEN, "conn": 7}})
    await b.step({"reject": 7})
    assert not b.conn(7).due["ack"]
    await b.step({"reject": 8})
    assert not b.conn(8).due["ack"]
    # A reject in the cycle of an ACK frame stays owed, since that frame was formed before
    await b.step({"reject": 6, "tx": {"conn": 6, "kind": K_ACK, "seq": b.conn(6).ptr,
                                      "len": 0, "desc": 0, "skip": 0}})
    assert b.conn(6).due["ack"]
    await b.idle(5)


@cocotb.test()
async def persist_waits_for_fit(dut):
    """The persist timer runs only when the message at SND.PTR does not fit the window, so a
    message that fits but is not ready sends no probe."""
    b = Bench(dut, Config(tick=1, persist=6))
    await b.start()
    await b.open(2, wnd=2000)
    s = b.conn(2)
    # A message of 1,400 bytes that is not ready is known from its admission and fits, and a
    # second one behind it changes nothing
    await b.admit_one(2, 1400)
    assert s.known and s.rest == 1400
    await b.admit_one(2, 1000)
    for _ in range(100):
        await b.step()
        assert s.tkind == T_NONE and not s.due["probe"]
    # The peer's window closes below the message, and probes follow
    await b.step({"seg": b.segment(2, wnd=1000)})
    probes = 0
    for _ in range(150):
        await b.step()
        if s.due["probe"]:
            probes += 1
            await b.step({"tx": {"conn": 2, "kind": K_PROBE, "seq": b.nxt[2] - 1, "len": 0,
                                 "desc": 0, "skip": 0}})
    assert probes >= 3
    # Sending the message forgets its length
    await b.step({"seg": b.segment(2, wnd=2000)})
    await b.step({"tx": {"conn": 2, "kind": K_DATA, "seq": s.ptr, "len": 1400, "desc": s.pdesc,
                         "skip": 0}})
    assert not s.known
    await b.step()
    assert s.tkind == T_RETX
    await b.idle(5)


def never_persist(b, c):
    s = b.conn(c)
    assert s.tkind != T_PERSIST and not s.due["probe"], f"cycle {b.cycle}: persist on {c}"


@cocotb.test()
async def persist_first_message_fits(dut):
    """Two messages admitted behind nothing, the window takes the first and not both: the
    first is known from its admission, so the timer never turns to persist while it waits."""
    b = Bench(dut, Config(tick=1, persist=1, rto_init=200, rto_max=200))
    await b.start()
    await b.open(0, wnd=1000)
    s = b.conn(0)
    first = await b.admit_one(0, 600)
    assert s.known and s.rest == 600
    await b.admit_one(0, 600)
    # The first message waits for its turn, long past the persist time
    for _ in range(300):
        await b.step()
        never_persist(b, 0)
    assert b.model.stats["length_read"] == 0
    # It is sent, and acknowledged with the window unchanged: the second one fits
    await b.step({"tx": {"conn": 0, "kind": K_DATA, "seq": first["seq"], "len": 600,
                         "desc": first["desc"], "skip": 0}})
    for _ in range(20):
        await b.step()
        never_persist(b, 0)
    assert s.known and s.rest == 600 and s.tkind == T_RETX
    await b.step({"seg": b.segment(0, ack=s.max, wnd=1000)})
    for _ in range(200):
        await b.step()
        never_persist(b, 0)
    await b.idle(5)


@cocotb.test()
async def persist_after_lookup(dut):
    """The next message's length is looked up while the message before it is in flight, and
    decides the persist timer once that one is acknowledged."""
    b = Bench(dut, Config(tick=1, persist=4, rto_init=300, rto_max=300))
    await b.start()
    await b.open(6, wnd=1000)
    s = b.conn(6)
    first = await b.admit_one(6, 600)
    second = await b.admit_one(6, 700)
    await b.admit_one(6, 300)
    await b.step({"tx": {"conn": 6, "kind": K_DATA, "seq": first["seq"], "len": 600,
                         "desc": first["desc"], "skip": 0}})
    assert s.ptr == second["seq"] and s.pdesc == second["desc"] and not s.known
    # Request, answer three cycles later, hold, read, compare: known from the sixth cycle on
    for _ in range(6):
        assert not s.known and s.tkind != T_PERSIST
        await b.step()
    assert s.known and s.rest == 700 and b.model.stats["length_read"] == 1
    # The window left after the acknowledgement takes the second message but not the third
    await b.idle(10)
    await b.step({"seg": b.segment(6, ack=s.max, wnd=800)})
    for _ in range(100):
        await b.step()
        never_persist(b, 6)
    # Below the second message's length the timer turns to persist and a probe is owed
    await b.step({"seg": b.segment(6, wnd=500)})
    await b.step()
    await b.step()
    assert s.tkind == T_PERSIST
    for _ in range(40):
        await b.step()
        if s.due["probe"]:
            break
    assert s.due["probe"]
    await b.idle(5)


async def until_probe(b, c, cycles=60):
    s = b.conn(c)
    kinds = []
    for _ in range(cycles):
        await b.step()
        kinds.append(s.tkind)
        if s.due["probe"]:
            break
    assert T_PERSIST in kinds[:3] and s.due["probe"], f"cycle {b.cycle}: timer kinds {kinds}"


@cocotb.test()
async def lookup_void_on_write(dut):
    """An admission at SND.MAX sets the length while a request is on its way, and the answer
    is discarded. The rewind that removed the message there drops the length again, and a
    round-robin request finds the new message."""
    b = Bench(dut, Config(tick=1, persist=2, rto_init=300, rto_max=300))
    await b.start()
    await b.open(3, wnd=1000)
    s = b.conn(3)
    first = await b.admit_one(3, 100)
    second = await b.admit_one(3, 200)
    await b.step({"tx": {"conn": 3, "kind": K_DATA, "seq": first["seq"], "len": 100,
                         "desc": first["desc"], "skip": 0}})
    assert b.model.look_req["prio"] and b.model.look_req["desc"] == second["desc"]
    # A cancel removes the second message, and a new one takes its sequence numbers
    b.rings[3][second["desc"] & INDEX].live = False
    b.nxt[3] = second["seq"]
    tail = b.tail[3]
    voids = b.model.stats["look_void"]
    again = await b.admit_one(3, 30)
    assert again["seq"] == s.max and again["desc"] == tail and s.known and s.rest == 30
    await b.idle(3)
    assert b.model.stats["look_void"] == voids + 1 and b.model.look_hold is None
    assert s.known and s.rest == 30
    # The rewind reaches the unit, and MAX.DESC names the new message
    rr = b.model.stats["look_rr"]
    await b.step({"rewind": {"conn": 3, "seq": second["seq"], "desc": tail, "nxt_moved": True}})
    assert not s.known and s.mdesc == tail
    cycles = 0
    while not s.known:
        never_persist(b, 3)
        await b.step()
        cycles += 1
    assert cycles == 7 and s.rest == 30 and b.model.stats["look_rr"] == rr + 1, cycles
    # The acknowledgement leaves a window that the 30 bytes take
    await b.idle(3)
    await b.step({"seg": b.segment(3, ack=s.max, wnd=150)})
    for _ in range(60):
        await b.step()
        never_persist(b, 3)
    await b.idle(5)


@cocotb.test()
async def lookup_held_by_admissions(dut):
    """Two frame events in a row: the first asks at once and the second round robin. Eight
    admission writes hold both answers, the held one is read in the first cycle without a
    write and the queued one in the next."""
    b = Bench(dut, Config(tick=1, persist=2, rto_init=300, rto_max=300))
    await b.start()
    for c, head in ((1, 0x100), (2, 0x200), (4, 0x300)):
        b.head[c] = head
        await b.open(c, wnd=1000)
    firsts = [await b.admit_one(c, 100) for c in (1, 2)]
    seconds = [await b.admit_one(c, 500) for c in (1, 2)]
    for c, first in zip((1, 2), firsts):
        await b.step({"tx": {"conn": c, "kind": K_DATA, "seq": first["seq"], "len": 100,
                             "desc": first["desc"], "skip": 0}})
    assert b.model.look_req is None and b.model.look_tags[0]["prio"]
    for _ in range(8):
        await b.admit_one(4, 10)
        assert b.model.look_read is None
    assert b.model.look_hold["conn"] == 1 and b.model.look_queue[0]["conn"] == 2
    assert not b.conn(1).known and not b.conn(2).known
    await b.step()
    assert b.model.look_read["conn"] == 1
    await b.step()
    assert b.conn(1).known and b.conn(1).rest == 500 and b.model.look_read["conn"] == 2
    await b.step()
    assert b.conn(2).known and b.conn(2).rest == 500
    # A request whose message is removed in its own cycle finds nothing. SND.NXT is then at
    # SND.MAX, so nothing is asked again, and the next admission there gives the length.
    removed = await b.admit_one(1, 50)
    await b.step({"tx": {"conn": 1, "kind": K_DATA, "seq": seconds[0]["seq"], "len": 500,
                         "desc": seconds[0]["desc"], "skip": 0}})
    assert b.model.look_req["desc"] == removed["desc"]
    b.rings[1][removed["desc"] & INDEX].live = False
    b.nxt[1] = removed["seq"]
    none = b.model.stats["look_none"]
    await b.idle(4)
    assert b.model.stats["look_none"] == none + 1 and b.model.look_req is None
    assert not b.conn(1).known
    await b.step({"rewind": {"conn": 1, "seq": removed["seq"], "desc": b.tail[1],
                             "nxt_moved": True}})
    await b.admit_one(1, 70)
    assert b.conn(1).known and b.conn(1).rest == 70
    await b.idle(5)


async def removed_between(dut, removed_len, reused_len, wnd, probe):
    """P sent and acknowledged with the window shut, W waits, R admitted behind W is removed
    by a cancel and Z reuses its sequence numbers. W is sent, so MAX.DESC names R, and W is
    acknowledged with a window of wnd."""
    b = Bench(dut, Config(tick=1, persist=3, rto_init=300, rto_max=300))
    await b.start()
    await b.open(0, wnd=1000)
    s = b.conn(0)
    await b.send(0, 300)
    await b.idle(3)
    await b.step({"seg": b.segment(0, ack=s.max, wnd=0)})
    waiting = await b.admit_one(0, 100)
    assert s.known and s.rest == 100
    removed = await b.admit_one(0, removed_len)
    b.rings[0][removed["desc"]].live = False
    b.nxt[0] = removed["seq"]
    await b.step({"rewind": {"conn": 0, "seq": removed["seq"], "desc": b.tail[0],
                             "nxt_moved": True}})
    assert s.known and s.mdesc == waiting["desc"]
    reused = await b.admit_one(0, reused_len)
    assert reused["seq"] == removed["seq"]
    # The window opens, a probe owed while it was shut leaves, and W is sent
    await b.idle(3)
    await b.step({"seg": b.segment(0, wnd=300)})
    await b.step()
    if s.due["probe"]:
        await b.step({"tx": {"conn": 0, "kind": K_PROBE, "seq": b.nxt[0] - 1, "len": 0,
                             "desc": 0, "skip": 0}})
    requests = b.model.stats["look_prio"] + b.model.stats["look_rr"]
    await b.step({"tx": {"conn": 0, "kind": K_DATA, "seq": waiting["seq"], "len": 100,
                         "desc": waiting["desc"], "skip": 0}})
    assert s.mdesc == removed["desc"] and s.pdesc == removed["desc"] and not s.known
    # One request, made at once, finds Z past R
    for _ in range(6):
        assert not s.known
        await b.step()
    assert s.known and s.rest == reused_len
    assert b.model.stats["look_prio"] + b.model.stats["look_rr"] == requests + 1
    await b.step({"seg": b.segment(0, ack=s.max, wnd=wnd)})
    if probe:
        await until_probe(b, 0)
    else:
        for _ in range(100):
            await b.step()
            never_persist(b, 0)
    await b.idle(5)


@cocotb.test()
async def removed_shorter_at_max(dut):
    """A removed message of 100 bytes lies where the 300-byte message at SND.MAX is, and the
    window after W is 200 bytes: the timer runs."""
    await removed_between(dut, 100, 300, 200, probe=True)


@cocotb.test()
async def removed_longer_at_max(dut):
    """A removed message of 400 bytes lies where the 250-byte message at SND.MAX is, and the
    window after W is 300 bytes: the timer never runs."""
    await removed_between(dut, 400, 250, 300, probe=False)


@cocotb.test()
async def go_back_onto_removed_head(dut):
    """Q is sent and rejected, R behind it is cancelled, and Y and Z reuse their sequence
    numbers. With Q freed, the walker's head is R, which starts after SND.UNA, and a timeout
    puts PTR.DESC there. The length of the message at SND.MAX is unchanged by the go-back."""
    b = Bench(dut, Config(tick=2, rto_init=4, rto_max=400, persist=3))
    await b.start()
    b.head[7] = 0x40
    await b.open(7, wnd=1000)
    s = b.conn(7)
    rejected = await b.send(7, 100)
    removed = await b.admit_one(7, 200)
    assert s.known and s.rest == 200 and s.mdesc == 0x41
    # Both are removed, and the rewind reaches the unit
    for desc in (0x40, 0x41):
        b.rings[7][desc].live = False
    b.nxt[7] = rejected
    await b.step({"rewind": {"conn": 7, "seq": rejected, "desc": 0x42, "nxt_moved": True}})
    assert s.max == rejected and not s.known and s.mdesc == 0x42
    # The walker frees the rejected message
    b.free(7, 0x40)
    b.head[7] = 0x41
    first = await b.admit_one(7, 150)
    assert s.known and s.rest == 150
    second = await b.admit_one(7, 300)
    assert first["seq"] == rejected and first["desc"] == 0x42 and second["desc"] == 0x43
    await b.step({"tx": {"conn": 7, "kind": K_DATA, "seq": first["seq"], "len": 150,
                         "desc": 0x42, "skip": 0}})
    for _ in range(6):
        await b.step()
    assert s.known and s.rest == 300
    while not b.counts.get("rto"):
        await b.step()
    assert s.ptr == s.una and s.pdesc == 0x41
    assert b.rings[7][0x41].seq != s.ptr and lt(s.ptr, b.rings[7][0x41].seq)
    assert s.known and s.rest == 300
    # The scheduler skips R and resends Y, which the peer acknowledges with room for Z
    await b.step({"tx": {"conn": 7, "kind": K_NONE, "seq": 0, "len": 0, "desc": 0x41,
                         "skip": 1}})
    await b.step({"tx": {"conn": 7, "kind": K_RESEND, "seq": first["seq"], "len": 150,
                         "desc": 0x42, "skip": 0}})
    await b.idle(3)
    reads = b.model.stats["length_read"]
    await b.step({"seg": b.segment(7, ack=s.max, wnd=400)})
    for _ in range(100):
        await b.step()
        never_persist(b, 7)
    assert b.model.stats["length_read"] == reads
    # A window below Z starts the timer at once
    await b.step({"seg": b.segment(7, wnd=200)})
    await until_probe(b, 7)
    await b.idle(5)


@cocotb.test()
async def known_after_go_back(dut):
    """Ten messages are sent, a timeout goes back, three are resent, and one acknowledgement
    takes all ten and passes SND.PTR. The message behind them was known from its admission
    at SND.MAX, so the timer decides at once and no look-up runs."""
    b = Bench(dut, Config(tick=2, rto_init=4, rto_max=400, persist=2))
    await b.start()
    b.head[11] = 0x2C0
    await b.open(11, wnd=4000)
    s = b.conn(11)
    sent = [await b.send(11, 100) for _ in range(10)]
    waiting = await b.admit_one(11, 300)
    assert s.known and s.rest == 300 and s.mdesc == 0x2CA
    await b.admit_one(11, 900)
    while not b.counts.get("rto"):
        await b.step()
    assert s.ptr == s.una and s.pdesc == 0x2C0
    for k, seq in enumerate(sent[:3]):
        await b.step({"tx": {"conn": 11, "kind": K_RESEND, "seq": seq, "len": 100,
                             "desc": 0x2C0 + k, "skip": 0}})
    assert s.ptr == sent[3] and s.known
    reads = b.model.stats["look_prio"] + b.model.stats["look_rr"]
    # The acknowledgement reaches SND.MAX with a window that takes the waiting message only
    await b.step({"seg": b.segment(11, ack=waiting["seq"], wnd=1000)})
    assert s.ptr == s.una == s.max and s.known and s.rest == 300
    # The walker frees the ten, one a cycle
    for k in range(10):
        b.free(11, 0x2C0 + k)
        b.head[11] = 0x2C1 + k
        await b.step()
        never_persist(b, 11)
    for _ in range(100):
        await b.step()
        never_persist(b, 11)
    assert b.model.stats["look_prio"] + b.model.stats["look_rr"] == reads
    # The same with a window below the waiting message
    await b.step({"seg": b.segment(11, wnd=250)})
    await until_probe(b, 11)
    await b.idle(5)


@cocotb.test()
async def rewind_at_max(dut):
    """A cancel removes the message at SND.MAX while a go-back has SND.PTR behind it. The
    rewind drops the length, and the next admission there gives it again in its own cycle,
    also when the rewind reaches the unit in that cycle."""
    b = Bench(dut, Config(tick=2, rto_init=4, rto_max=400, persist=3))
    await b.start()
    await b.open(9, wnd=1000)
    s = b.conn(9)
    sent_desc = s.pdesc
    sent = await b.send(9, 200)
    cancelled = await b.admit_one(9, 400)
    assert s.known and s.rest == 400
    while not b.counts.get("rto"):
        await b.step()
    assert s.ptr == sent
    b.rings[9][cancelled["desc"]].live = False
    b.nxt[9] = cancelled["seq"]
    tail = b.tail[9]
    await b.step({"rewind": {"conn": 9, "seq": cancelled["seq"], "desc": tail,
                             "nxt_moved": True}})
    assert s.max == cancelled["seq"] and s.ptr == sent and not s.known and s.mdesc == tail
    await b.idle(3)
    assert not s.known and b.model.look_req is None
    # The next admission there is known at once. The first message is resent and
    # acknowledged, and the new one does not fit the window.
    again = await b.admit_one(9, 1200)
    assert again["seq"] == s.max and again["desc"] == tail and s.known and s.rest == 1200
    await b.step({"tx": {"conn": 9, "kind": K_RESEND, "seq": sent, "len": 200,
                         "desc": sent_desc, "skip": 0}})
    await b.idle(2)
    await b.step({"seg": b.segment(9, ack=again["seq"], wnd=1000)})
    await until_probe(b, 9)
    # The window opens, and the probe owed leaves
    await b.step({"seg": b.segment(9, wnd=1460)})
    await b.step()
    await b.step({"tx": {"conn": 9, "kind": K_PROBE, "seq": b.nxt[9] - 1, "len": 0,
                         "desc": 0, "skip": 0}})
    assert not s.due["probe"]
    # A cancel removes that one too, and its rewind reaches the unit in the cycle of the
    # next admission there. The rewind wins, and a look-up at MAX.DESC finds the new message.
    b.rings[9][again["desc"]].live = False
    b.nxt[9] = again["seq"]
    tail = b.tail[9]
    await b.idle(2)
    await b.step({"rewind": {"conn": 9, "seq": again["seq"], "desc": tail, "nxt_moved": True},
                  "adm": {"conn": 9, "len": 500}})
    assert not s.known and s.mdesc == tail
    for _ in range(7):
        never_persist(b, 9)
        await b.step()
    assert s.known and s.rest == 500
    for _ in range(60):
        await b.step()
        never_persist(b, 9)
    await b.idle(5)


@cocotb.test()
async def lookup_follows_head(dut):
    """The walker frees the descriptor at MAX.DESC while the answer of a request from there is
    on its way. MAX.DESC follows the head, the answer is discarded and a request from the new
    MAX.DESC finds the message."""
    b = Bench(dut, Config(tick=1, persist=3, rto_init=300, rto_max=300))
    await b.start()
    b.head[4] = 0x80
    await b.open(4, wnd=1000)
    s = b.conn(4)
    first = await b.admit_one(4, 100)
    removed = await b.admit_one(4, 200)
    b.rings[4][removed["desc"] & INDEX].live = False
    b.nxt[4] = removed["seq"]
    await b.step({"rewind": {"conn": 4, "seq": removed["seq"], "desc": b.tail[4],
                             "nxt_moved": True}})
    reused = await b.admit_one(4, 300)
    await b.step({"tx": {"conn": 4, "kind": K_DATA, "seq": first["seq"], "len": 100,
                         "desc": first["desc"], "skip": 0}})
    assert s.mdesc == removed["desc"] and not s.known
    assert b.model.look_req == {"conn": 4, "desc": removed["desc"], "prio": True, "live": True}
    # The first message is acknowledged, and the walker frees both
    await b.step({"seg": b.segment(4, ack=s.max)})
    voids = b.model.stats["look_void"]
    for desc in (first["desc"], removed["desc"]):
        b.free(4, desc)
        b.head[4] = b.model.ring_next(4, desc)
        await b.step()
    assert s.mdesc == reused["desc"] and s.void
    await b.step()
    assert b.model.stats["look_void"] == voids + 1 and b.model.look_hold is None
    cycles = 0
    while not s.known:
        await b.step()
        cycles += 1
    assert s.rest == 300 and cycles == 7, cycles
    for _ in range(60):
        await b.step()
        never_persist(b, 4)
    await b.idle(5)


@cocotb.test()
async def removed_messages_passed(dut):
    """Three messages behind the first are removed and a later one reuses their sequence
    numbers. Once the first is sent, one request finds the new message at SND.MAX past the
    three removed descriptors, in the same six cycles as with none between."""
    b = Bench(dut, Config(tick=1, persist=2, rto_init=300, rto_max=300))
    await b.start()
    await b.open(8, wnd=1000)
    s = b.conn(8)
    first = await b.admit_one(8, 400)
    removed = [await b.admit_one(8, 100) for _ in range(3)]
    b.nxt[8] = removed[0]["seq"]
    for m in removed:
        b.rings[8][m["desc"] & INDEX].live = False
    await b.idle(3)
    await b.step({"rewind": {"conn": 8, "seq": removed[0]["seq"], "desc": b.tail[8],
                             "nxt_moved": True}})
    reused = await b.admit_one(8, 50)
    await b.step({"tx": {"conn": 8, "kind": K_DATA, "seq": first["seq"], "len": 400,
                         "desc": first["desc"], "skip": 0}})
    cycles = 0
    while not s.known:
        await b.step()
        cycles += 1
        assert cycles < 30
    assert s.rest == 50 and cycles == 6, cycles
    # The scheduler's skips of the removed descriptors change nothing
    for m in removed:
        await b.step({"tx": {"conn": 8, "kind": K_NONE, "seq": 0, "len": 0, "desc": m["desc"],
                             "skip": 1}})
        assert s.known and s.rest == 50
    assert s.pdesc == reused["desc"]
    await b.step({"seg": b.segment(8, ack=s.max, wnd=1000)})
    for _ in range(40):
        await b.step()
        never_persist(b, 8)
    await b.idle(5)


async def frame_to_known(b, c, frame, inputs=None):
    """Send a frame and count the cycles until the length at SND.MAX is known. inputs gives
    the other events of each cycle from the frame's on."""
    s = b.conn(c)
    inputs = inputs or (lambda k: {})
    await b.step({**inputs(0), "tx": frame})
    cycles = 0
    while not s.known:
        cycles += 1
        await b.step(inputs(cycles))
        assert cycles < 60, f"length on {c} not known"
    return cycles


@cocotb.test()
async def sixty_removed_before_next(dut):
    """F fills the window, M1 waits behind it, then 60 one-byte messages that a cancel
    removes, then M2 of 200 bytes. When M1 is sent, M2's length is known as soon as with
    nothing between, and M1's acknowledgement with a window of 60 arms the persist timer at
    once."""
    cfg = Config(tick=1, persist=1, rto_init=20000, rto_max=40000)
    cfg.log2 = [7] * CONNS
    b = Bench(dut, cfg)
    await b.start()
    await b.open(0, wnd=100)
    s = b.conn(0)
    sent = await b.send(0, 100)
    m1 = await b.admit_one(0, 60)
    removed = [await b.admit_one(0, 1) for _ in range(60)]
    for m in removed:
        b.rings[0][m["desc"] & INDEX].live = False
    b.nxt[0] = removed[0]["seq"]
    tail = b.tail[0]
    await b.step({"rewind": {"conn": 0, "seq": removed[0]["seq"], "desc": tail,
                             "nxt_moved": True}})
    m2 = await b.admit_one(0, 200)
    assert m2["seq"] == removed[0]["seq"] and m2["desc"] == tail
    await b.idle(3)
    await b.step({"seg": b.segment(0, ack=(sent + 100) & MASK, wnd=60)})
    await b.step()
    frame = {"conn": 0, "kind": K_DATA, "seq": m1["seq"], "len": 60, "desc": m1["desc"],
             "skip": 0}
    cycles = await frame_to_known(b, 0, frame)
    assert cycles == 6 and s.rest == 200, cycles
    await b.idle(20)
    await b.step({"seg": b.segment(0, ack=s.max, wnd=60)})
    await until_probe(b, 0)
    await b.idle(5)


@cocotb.test()
async def lookups_under_admissions(dut):
    """Frame events of six connections in six cycles, with admission writes in two cycles of
    every three: the first asks at once, the rest round robin as the queue has room, and all
    lengths are found. Then frame events a frame apart, each known within 16 cycles."""
    b = Bench(dut, Config(tick=1, persist=2, rto_init=3000, rto_max=3000))
    await b.start()
    conns = list(range(6))
    for c in conns + [9]:
        b.head[c] = c * 64
        await b.open(c, wnd=4000)
    firsts = {c: await b.admit_one(c, 100) for c in conns}
    seconds = {c: await b.admit_one(c, 300 + c) for c in conns}

    def admissions(k):
        return {"adm": {"conn": 9, "len": 10}} if k % 3 != 2 else {}

    start = b.cycle
    longest_queue = 0
    for k, c in enumerate(conns):
        await b.step({**admissions(k), "tx": {"conn": c, "kind": K_DATA, "seq": firsts[c]["seq"],
                                             "len": 100, "desc": firsts[c]["desc"], "skip": 0}})
    known_at = {}
    while len(known_at) < len(conns):
        await b.step(admissions(b.cycle - start))
        longest_queue = max(longest_queue, len(b.model.look_queue))
        for c in conns:
            if c not in known_at and b.conn(c).known:
                known_at[c] = b.cycle - start
                assert b.conn(c).rest == 300 + c
        assert b.cycle - start < 80, known_at
    assert known_at[0] <= 16 and longest_queue >= 2, (known_at, longest_queue)
    assert b.model.stats["look_rr"] >= len(conns) - 1
    # Frame events a frame apart, under the same admissions
    thirds = {c: await b.admit_one(c, 500 + c) for c in conns}
    for c in conns:
        frame = {"conn": c, "kind": K_DATA, "seq": seconds[c]["seq"], "len": 300 + c,
                 "desc": seconds[c]["desc"], "skip": 0}
        cycles = await frame_to_known(b, c, frame, admissions)
        assert cycles <= 16 and b.conn(c).rest == 500 + c, (c, cycles)
        await b.idle(21 - cycles)
    assert all(thirds[c]["desc"] == b.conn(c).mdesc for c in conns)
    await b.idle(5)


@cocotb.test()
async def full_ring_of_two(dut):
    """A ring of two descriptors holds A and B, both sent, so PTR.DESC is the tail, at the
    head's index with the other wrap bit. Taking A's report moves the head and leaves
    PTR.DESC and MAX.DESC in place, and C, admitted at the tail, is the next frame."""
    cfg = Config(tick=100, rto_init=100, rto_max=100)
    cfg.log2 = [1] * CONNS
    b = Bench(dut, cfg)
    await b.start()
    b.head[1] = 0x40
    await b.open(1, wnd=4000)
    s = b.conn(1)
    first = await b.send(1, 100)
    second = await b.send(1, 100)
    assert s.pdesc == 0x440 and s.mdesc == 0x440 and b.tail[1] == 0x440
    await b.idle(3)
    await b.step({"seg": b.segment(1, ack=(first + 100) & MASK)})
    b.free(1, 0x40)
    b.head[1] = 0x41
    await b.step()
    assert s.pdesc == 0x440 and s.mdesc == 0x440 and s.ptr == (second + 100) & MASK
    await b.idle(3)
    third = await b.send(1, 100)
    assert third == (second + 100) & MASK and s.pdesc == 0x441
    # B is acknowledged and freed too, and the head passes nothing of ours
    await b.idle(3)
    await b.step({"seg": b.segment(1, ack=s.max)})
    b.free(1, 0x41)
    b.head[1] = 0x440
    await b.step()
    assert s.pdesc == 0x441 and s.mdesc == 0x441
    await b.idle(5)


@cocotb.test()
async def ring_of_one(dut):
    """In a ring of one descriptor every step flips the wrap bit, so PTR.DESC after a frame is
    the tail, never the head, and each message in turn is sent once."""
    cfg = Config(tick=100, rto_init=100, rto_max=100)
    cfg.log2 = [0] * CONNS
    b = Bench(dut, cfg)
    await b.start()
    b.head[0] = 0x000
    await b.open(0, wnd=4000)
    s = b.conn(0)
    for k in range(3):
        index_pos = 0x400 * (k % 2)
        assert s.pdesc == index_pos and b.tail[0] == index_pos
        seq = await b.send(0, 8)
        assert s.pdesc == index_pos ^ 0x400 and s.mdesc == s.pdesc
        await b.idle(3)
        await b.step({"seg": b.segment(0, ack=(seq + 8) & MASK)})
        b.free(0, index_pos)
        b.head[0] = index_pos ^ 0x400
        await b.step()
        assert s.pdesc == index_pos ^ 0x400 and s.ptr == s.max == s.una
    await b.idle(5)


@cocotb.test()
async def rto_registers_lowered(dut):
    """RTO_INIT and RTO_MAX are lowered from 200 and 6,400 to 20 and 40 while a connection
    holds a timeout of 200. The connection keeps it until its next acknowledgement, which
    sets 20, and a timeout then doubles it to 40."""
    b = Bench(dut, Config(tick=10, rto_init=200, rto_max=6400, retry_limit=5))
    await b.start()
    await b.open(2)
    s = b.conn(2)
    sent = await b.send(2, 100)
    await b.idle(3)
    await b.step({"seg": b.segment(2, ack=(sent + 100) & MASK)})
    assert s.rto == 200
    b.set_rto(20, 40)
    await b.idle(30)
    assert s.rto == 200
    base = s.max
    await b.send(2, 100)
    await b.send(2, 100)
    await b.idle(3)
    await b.step({"seg": b.segment(2, ack=(base + 100) & MASK)})
    assert s.rto == 20
    cycles = 0
    while not b.counts.get("rto"):
        await b.step()
        cycles += 1
        assert cycles < 20 * 10 + 60
    assert s.rto == 40 and cycles >= 20 * 10
    await b.idle(5)


@cocotb.test()
async def poisoned_end_across_ring_end(dut):
    """An underrun end names a message by index alone. In a ring of four whose head is at its
    last descriptor, the third message sits past the region's end, and PTR.DESC goes back
    to its position with the wrap bit flipped."""
    cfg = Config(tick=100, rto_init=100, rto_max=100)
    cfg.log2 = [2] * CONNS
    b = Bench(dut, cfg)
    await b.start()
    b.head[8] = 0x20F
    await b.open(8, wnd=4000)
    s = b.conn(8)
    seqs = [await b.send(8, 40) for _ in range(3)]
    assert s.pdesc == 0x60E
    await b.step({"end": {"conn": 8, "kind": K_DATA, "desc": 0x20D, "seq": seqs[2],
                          "poison": P_UNDERRUN}})
    assert s.ptr == seqs[2] and s.pdesc == 0x60D
    await b.step({"end": {"conn": 8, "kind": K_DATA, "desc": 0x20F, "seq": seqs[0],
                          "poison": P_SUM}})
    assert s.ptr == seqs[0] and s.pdesc == 0x20F
    await b.idle(5)


@cocotb.test()
async def lookup_waits_for_rewind(dut):
    """M (4 bytes, cut-through) is admitted on connection 0 at d with sequence S. A cancel
    removes it and a waiting message on each of connections 1 to 15, whose rewinds leave
    first. N (8 bytes) takes S at d + 1 in the cycle that M's frame event arrives, which
    moves SND.MAX to S + 4 and MAX.DESC to d + 1. No request leaves while the rewind waits,
    and once it arrives a request finds N at SND.MAX. Then an answer that returns while a
    rewind waits is discarded."""
    b = Bench(dut, Config(tick=100, persist=50, rto_init=1000, rto_max=1000))
    await b.start()
    for c in range(CONNS):
        b.head[c] = b.tail[c] = c * 64
        await b.open(c, wnd=4000)
    waiting = {c: await b.admit_one(c, 100 + c) for c in range(1, CONNS)}
    s = b.conn(0)
    m = await b.admit_one(0, 4)
    assert s.known and s.rest == 4
    d, seq = m["desc"], m["seq"]

    # The cancel: SND.NXT back at once, the flag from the next cycle on
    for c in range(CONNS):
        removed = m if c == 0 else waiting[c]
        b.rings[c][removed["desc"] & INDEX].live = False
        b.nxt[c] = removed["seq"]
    tails = list(b.tail)
    await b.step()
    b.wait = [True] * CONNS
    n = await b.step_with_admission(0, 8, {"tx": {"conn": 0, "kind": K_DATA, "seq": seq,
                                                  "len": 4, "desc": d, "skip": 0}})
    assert n["seq"] == seq and n["desc"] == b.model.ring_next(0, d)
    assert s.max == (seq + 4) & MASK and s.mdesc == n["desc"] and not s.known
    assert b.model.look_req is None and b.model.stats["look_deferred"] == 1

    # The rewinds leave one a cycle, connection 0 last
    for c in list(range(1, CONNS)) + [0]:
        b.wait[c] = False
        await b.step({"rewind": {"conn": c, "seq": b.nxt[c] if c else seq, "desc": tails[c],
                                 "nxt_moved": True}})
        assert b.model.look_req is None and not s.known
    assert s.max == seq and s.mdesc == n["desc"] and s.ptr == seq
    cycles = 0
    while not s.known:
        await b.step()
        cycles += 1
        assert cycles < 20
    assert s.rest == 8 and b.model.stats["look_miss"] == 0

    # P is sent with Q behind it, and the request for Q leaves just before a cancel of both.
    # R takes their sequence numbers and would answer for SND.MAX at P's end, 100 bytes
    # into R, but the answer returns while the rewind waits.
    s = b.conn(2)
    p = await b.admit_one(2, 100)
    q = await b.admit_one(2, 200)
    await b.step({"tx": {"conn": 2, "kind": K_DATA, "seq": p["seq"], "len": 100,
                         "desc": p["desc"], "skip": 0}})
    assert b.model.look_req == {"conn": 2, "desc": q["desc"], "prio": True, "live": True}
    for removed in (p, q):
        b.rings[2][removed["desc"] & INDEX].live = False
    b.nxt[2] = p["seq"]
    tail = b.tail[2]
    await b.step()
    b.wait[2] = True
    r = await b.admit_one(2, 300)
    assert r["seq"] == p["seq"] and r["desc"] == tail and not s.known
    discarded = b.model.stats["look_wait"]
    await b.idle(2)
    assert b.model.stats["look_wait"] == discarded + 1 and b.model.look_hold is None
    await b.idle(4)
    assert not s.known
    b.wait[2] = False
    await b.step({"rewind": {"conn": 2, "seq": p["seq"], "desc": tail, "nxt_moved": True}})
    assert s.max == p["seq"] and s.mdesc == tail
    cycles = 0
    while not s.known:
        await b.step()
        cycles += 1
        assert cycles < 20
    assert s.rest == 300
    await b.idle(5)


@cocotb.test()
async def rewind_after_open(dut):
    """A cancel leaves a rewind waiting on a connection that is then aborted, freed and
    opened again with a new ISS. The old rewind reaches the unit in the cycle of OPEN on
    connection 5 and in the cycle after it on connection 6, and both are ignored."""
    b = Bench(dut, Config(tick=100, rto_init=1000, rto_max=1000))
    await b.start()
    for c in (5, 6):
        b.head[c] = b.tail[c] = c * 64
        await b.open(c, wnd=4000)
    old = {}
    for c in (5, 6):
        await b.send(c, 100)
        removed = await b.admit_one(c, 50)
        b.rings[c][removed["desc"] & INDEX].live = False
        b.nxt[c] = removed["seq"]
        old[c] = (removed["seq"], b.tail[c])
        await b.step()
        b.wait[c] = True
        await b.step({"cmd": {"cmd": CMD_ABORT, "conn": c}})
        assert b.conn(c).state == CLOSED
    # The walker takes the reports and frees the region
    for c in (5, 6):
        for index in sorted(b.rings[c]):
            b.free(c, index)
        b.head[c] = b.tail[c]
        await b.step()
    for c in (5, 6):
        b.cfg.iss[c] = (old[c][0] + 0x1000) & MASK
    dut.or_iss.value = pack(b.cfg.iss, 32)

    # Connection 5: the rewind in the cycle of OPEN
    b.wait[5] = False
    await b.step({"cmd": {"cmd": CMD_OPEN, "conn": 5},
                  "rewind": {"conn": 5, "seq": old[5][0], "desc": old[5][1], "nxt_moved": True}})
    # Connection 6: the rewind in the cycle after OPEN, with the connection in SYN_SENT
    await b.step({"cmd": {"cmd": CMD_OPEN, "conn": 6}})
    b.wait[6] = False
    await b.step({"rewind": {"conn": 6, "seq": old[6][0], "desc": old[6][1],
                             "nxt_moved": True}})
    for c in (5, 6):
        s = b.conn(c)
        iss = b.cfg.iss[c]
        assert s.state == SYN_SENT and s.una == iss and s.max == iss
        assert s.ptr == (iss + 1) & MASK and s.pdesc == b.head[c] and s.mdesc == b.head[c]
    # Both connections come up and send from the new ISS at the head
    for c in (5, 6):
        s = b.conn(c)
        await b.step({"tx": {"conn": c, "kind": K_SYN, "seq": s.una, "len": 0, "desc": 0,
                             "skip": 0}})
        await b.step({"seg": b.syn_ack(c)})
        assert s.state == ESTABLISHED
        head = b.head[c]
        first = await b.send(c, 60)
        assert first == (b.cfg.iss[c] + 1) & MASK and s.pdesc == b.model.ring_next(c, head)
    await b.idle(5)


@cocotb.test()
async def take_back_in_wrapped_ring_of_two(dut):
    """In a region of two descriptors whose head has come round to the last descriptor
    with the wrap bit set, D sits at the head and E past the region's end. An underrun
    end of each names its index alone, and PTR.DESC goes back to D at the head's position
    and to E with the wrap bit cleared."""
    cfg = Config(tick=100, rto_init=1000, rto_max=1000)
    cfg.log2 = [1] * CONNS
    b = Bench(dut, cfg)
    await b.start()
    b.head[3] = b.tail[3] = 0x40
    await b.open(3, wnd=4000)
    s = b.conn(3)
    seqs = {}
    for name in "ABC":
        seqs[name] = await b.send(3, 30)
        await b.idle(3)
        await b.step({"seg": b.segment(3, ack=s.max)})
        b.free(3, b.head[3])
        b.head[3] = b.model.ring_next(3, b.head[3])
        await b.step()
    assert b.head[3] == 0x441 and s.pdesc == 0x441
    seqs["D"] = await b.send(3, 30)
    seqs["E"] = await b.send(3, 30)
    assert s.pdesc == 0x041 and b.tail[3] == 0x041 and b.rings[3][0x40].seq == seqs["E"]
    await b.step({"end": {"conn": 3, "kind": K_DATA, "desc": 0x40, "seq": seqs["E"],
                          "poison": P_UNDERRUN}})
    assert s.ptr == seqs["E"] and s.pdesc == 0x040
    await b.step({"end": {"conn": 3, "kind": K_DATA, "desc": 0x41, "seq": seqs["D"],
                          "poison": P_SUM}})
    assert s.ptr == seqs["D"] and s.pdesc == 0x441
    # The resends follow from there
    await b.step({"tx": {"conn": 3, "kind": K_RESEND, "seq": seqs["D"], "len": 30,
                         "desc": 0x441, "skip": 0}})
    assert s.pdesc == 0x040 and s.ptr == seqs["E"]
    await b.idle(5)


# Random mix

class Accept:
    """The accept unit and the scheduler around the connection unit: rings of messages,
    SND.NXT, rewinds that wait, the report walker, and frames of the message at PTR.DESC."""

    SIZE = 64

    def __init__(self, b):
        self.b = b
        self.rng = b.rng
        self.rewinds = [None] * CONNS
        for c in range(CONNS):
            b.head[c] = b.tail[c] = c * self.SIZE

    def used(self, c):
        return self.b.dist(c, self.b.head[c], self.b.tail[c])

    def message_at(self, c, desc):
        if self.b.dist(c, self.b.head[c], desc) >= self.used(c):
            return None
        return self.b.rings[c].get(desc & INDEX)

    def walker(self, conns):
        """One report a cycle: the head message, once acknowledged or removed."""
        b = self.b
        c = self.rng.randrange(CONNS)
        m = self.message_at(c, b.head[c])
        if m is not None and (not m.live or not lt(conns[c].una, m.end())):
            if self.rng.random() < 0.6:
                b.free(c, m.desc)
                b.head[c] = b.model.ring_next(c, m.desc)

    def cancel(self, c, una):
        """Remove the messages from one that is not acknowledged on."""
        b = self.b
        live = [m for m in b.rings[c].values() if m.live and le(una, m.seq)]
        if not live:
            return
        first = self.rng.choice(live)
        for m in b.rings[c].values():
            if m.live and le(first.seq, m.seq):
                m.live = False
        b.nxt[c] = first.seq
        waiting = self.rewinds[c]
        if waiting is None or lt(first.seq, waiting[0]):
            self.rewinds[c] = (first.seq, b.tail[c])

    def frame(self, c, s):
        """A frame or a skip of the message at PTR.DESC."""
        m = self.message_at(c, s.pdesc)
        if m is None:
            return None
        if not m.live or not lt(s.una, m.end()):
            skip = {"conn": c, "kind": K_NONE, "seq": 0, "len": 0, "desc": s.pdesc, "skip": 1}
            # Half the removed ones are passed as after a look-up, with a jump to the first
            # live descriptor
            found = self.b.search(c, s.pdesc) if not m.live else None
            if found is not None and self.rng.random() < 0.5:
                skip.update(jump=1, to=found)
            return skip
        return {"conn": c, "kind": self.rng.choice([K_DATA, K_RESEND]), "seq": m.seq,
                "len": m.len, "desc": s.pdesc, "skip": 0}


def random_inputs(b, acc):
    rng = b.rng
    inp = {}
    conns = b.model.conns
    live = [c for c in range(CONNS) if conns[c].state != CLOSED]
    pending = [r is not None for r in acc.rewinds]

    # A closed connection's messages end, and the walker frees one a cycle
    for c in range(CONNS):
        if conns[c].state == CLOSED:
            for m in b.rings[c].values():
                m.live = False
    acc.walker(conns)

    # One admission a cycle at the ring tail, at most two cycles in a row as the message port
    # and a host send can give them
    if rng.random() < 0.3 and b.adm_run < 2:
        c = rng.randrange(CONNS)
        if conns[c].state in (ESTABLISHED, CLOSE_WAIT) and acc.used(c) < acc.SIZE - 8:
            inp["adm"] = {"conn": c, "len": rng.choice([rng.randint(1, 300),
                                                        rng.randint(1, 40)])}

    if rng.random() < 0.08:
        closed = [c for c in range(CONNS) if conns[c].state == CLOSED and acc.used(c) == 0]
        opts = []
        if closed:
            opts.append({"cmd": CMD_OPEN, "conn": rng.choice(closed)})
        if live:
            c = rng.choice(live)
            opts.append({"cmd": CMD_CLOSE if rng.random() < 0.7 else CMD_ABORT, "conn": c})
        if opts:
            inp["cmd"] = rng.choice(opts)
            if inp["cmd"]["cmd"] == CMD_OPEN:
                acc.rewinds[inp["cmd"]["conn"]] = None

    ready = [c for c in live if b.cycle - b.last_seg[c] >= 4]
    if ready and rng.random() < 0.3:
        c = rng.choice(ready)
        s = conns[c]
        if s.state == SYN_SENT:
            r = rng.random()
            seg = b.syn_ack(c, irs=rng.getrandbits(32), wnd=rng.randrange(0, 3000),
                            mss=rng.choice([None, 500, 1460, 2000]))
            if r < 0.1:
                seg["ack"] = (seg["ack"] + 3) & MASK
            elif r < 0.15:
                seg["flags"] = F_RST | F_ACK
        else:
            # The peer never holds data that a cancel removed, whose frames left poisoned
            r = rng.random()
            top = s.max
            if acc.rewinds[c] is not None and lt(acc.rewinds[c][0], top):
                top = acc.rewinds[c][0]
            inflight = (top - s.una) & MASK
            if r < 0.35:
                ack = s.una
            elif r < 0.8:
                ack = (s.una + rng.randint(0, inflight)) & MASK
            else:
                ack = (s.max + rng.randint(1, 50)) & MASK
            flags = F_ACK
            r = rng.random()
            if r < 0.04:
                flags |= F_RST
            elif r < 0.06:
                flags |= F_SYN
            length = rng.choice([0, 0, 0, rng.randint(1, 300)])
            takes = s.state in (ESTABLISHED, FIN_WAIT_1, FIN_WAIT_2)
            data = 0
            taken = 0
            if length:
                data = rng.choice([1, 1, 2, 3])
                if data == 1 and takes:
                    taken = rng.randint(0, length)
            fin = rng.random() < 0.08
            wnd = s.wnd if rng.random() < 0.6 else rng.randrange(0, 4000)
            seq = s.rnxt if rng.random() < 0.8 else rng.getrandbits(32)
            seg = b.segment(c, ack=ack, wnd=wnd, length=length, taken=taken, data=data,
                            fin=False, flags=flags, seq=seq)
            if fin:
                seg["flags"] |= F_FIN
                seg["fin"] = int(takes and data in (0, 1) and rng.random() < 0.8)
        inp["seg"] = seg

    if live and rng.random() < 0.05:
        inp["wupd"] = rng.choice(live)

    if rng.random() < 0.03:
        inp["reject"] = rng.choice(live or list(range(CONNS)))

    if rng.random() < 0.3:
        c = rng.choice(range(CONNS))
        s = conns[c]
        opts = []
        if s.state in DATA_STATES:
            frame = acc.frame(c, s)
            if frame:
                opts.append(frame)
        if s.due["syn"]:
            opts.append({"conn": c, "kind": K_SYN, "seq": s.una, "len": 0, "desc": 0, "skip": 0})
        if s.due["fin"] and s.ptr == b.nxt[c]:
            opts.append({"conn": c, "kind": K_FIN, "seq": b.nxt[c], "len": 0, "desc": 0,
                         "skip": 0})
        if s.due["rst"]:
            opts.append({"conn": c, "kind": K_RST, "seq": s.max, "len": 0, "desc": 0, "skip": 0})
        if s.due["probe"]:
            opts.append({"conn": c, "kind": K_PROBE, "seq": b.nxt[c] - 1, "len": 0, "desc": 0,
                         "skip": 0})
        if s.due["ack"] or s.due["dupack"] or s.due["wupd"]:
            opts.append({"conn": c, "kind": K_ACK, "seq": s.ptr, "len": 0, "desc": 0, "skip": 0})
        if opts:
            inp["tx"] = rng.choice(opts)

    # Frame ends: a poisoned one for underrun or sum names a message sent and still live
    if live and rng.random() < 0.05:
        c = rng.choice(live)
        s = conns[c]
        poison = rng.choice([P_NONE, P_CANCEL, P_UNDERRUN, P_SUM])
        sent = [m for m in b.rings[c].values()
                if m.live and le(s.una, m.seq) and lt(m.seq, s.ptr)]
        if sent:
            m = rng.choice(sent)
            inp["end"] = {"conn": c, "kind": rng.choice([K_DATA, K_RESEND]), "desc": m.desc,
                          "seq": m.seq, "poison": poison}
        elif poison in (P_NONE, P_CANCEL):
            inp["end"] = {"conn": c, "kind": K_DATA, "desc": rng.randrange(1024),
                          "seq": s.una, "poison": poison}

    # Cancels move SND.NXT back at once, and their rewinds reach the unit one a cycle later,
    # sometimes with a frame chosen before, often of a removed message
    if live and rng.random() < 0.02:
        c = rng.choice(live)
        if conns[c].state in (ESTABLISHED, CLOSE_WAIT) and "adm" not in inp:
            # Nor what an acknowledgement of this cycle takes
            una = conns[c].una
            seg = inp.get("seg")
            if seg and seg["conn"] == c and not seg["drop"] and lt(una, seg["ack"]):
                una = seg["ack"]
            acc.cancel(c, una)
    waiting = [c for c in range(CONNS) if acc.rewinds[c] is not None]
    if waiting and rng.random() < 0.3:
        c = rng.choice(waiting)
        seq, desc = acc.rewinds[c]
        acc.rewinds[c] = None
        inp["rewind"] = {"conn": c, "seq": seq, "desc": desc, "nxt_moved": True}
        # The frame's message was live when the scheduler chose it: still live, or removed
        # by this rewind
        m = acc.message_at(c, conns[c].pdesc)
        if (m is not None and (m.live or not lt(m.seq, seq)) and conns[c].state in DATA_STATES
                and rng.random() < 0.5):
            inp["tx"] = {"conn": c, "kind": K_DATA, "seq": m.seq, "len": m.len,
                         "desc": m.desc, "skip": 0}

    # acc_rewind_wait rises the cycle after the cancel and falls as the rewind leaves
    b.wait = [pending[c] and acc.rewinds[c] is not None for c in range(CONNS)]
    return inp


@cocotb.test()
async def random_mix(dut):
    """Random events on every connection, each cycle compared with the reference."""
    seed = int(cocotb.RANDOM_SEED)
    b = Bench(dut, Config(tick=3, rto_init=4, rto_max=16, retry_limit=4, persist=6,
                          time_wait=5), seed=seed)
    acc = Accept(b)
    await b.start()
    for _ in range(20000):
        await b.step(random_inputs(b, acc))
    for name in ("open", "abort", "rto", "fast", "rst_drop", "syn_drop", "ack_unsent",
                 "dup_acks"):
        assert b.counts.get(name, 0) > 0, f"random mix never produced {name}: {b.counts}"
    # An answer that finds nothing needs a rewind still on its way, and an answer that returns
    # while a rewind waits needs a cancel within three cycles of a request. The directed tests
    # set both up. A message that ends before SND.MAX is never found.
    assert b.model.stats["look_miss"] == 0, b.model.stats
    for name, value in b.model.stats.items():
        if name not in ("look_none", "look_miss", "look_wait"):
            assert value > 0, f"random mix never produced {name}: {b.model.stats}"
    states = {s.state for s in b.model.conns}
    dut._log.info("random mix counts %s %s, states at the end %s", b.counts, b.model.stats,
                  sorted(states))
