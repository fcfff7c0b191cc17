"""Standard feeds, instruments and rules shared by the top-level tests."""

from tb import frames as F
from tb import tables as T
from tb.env import TMPL_BUY, TMPL_SELL, TMPL_SHORT_BUY, TMPL_SHORT_SELL, Feed

SPACE_A = 0x11
SPACE_B = 0x22

# Poison feed in cents, wait-for-check feed in dollars, poison feed with a VLAN tag
FEED_A = dict(index=0, group=0xE0000101, port=20001, policy=0, key_space=SPACE_A,
              multiplier=1)
FEED_B = dict(index=1, group=0xE0000102, port=20002, policy=1, key_space=SPACE_B,
              multiplier=100)
FEED_C = dict(index=5, group=0xE0000101, port=20005, policy=0, key_space=SPACE_A,
              multiplier=3)


class Instrument:
    def __init__(self, index, value_a, value_b, small=None):
        self.index = index
        self.value_a = value_a
        self.value_b = value_b
        self.small = small

    def keys(self):
        out = [(self.value_a, SPACE_A, self.index), (self.value_b, SPACE_B, self.index)]
        if self.small is not None:
            out.append((self.small, SPACE_A, self.index))
        return out


def make_instruments(rng, count, with_small=True):
    indices = rng.sample(range(1, 4096), count)
    out = []
    for n, index in enumerate(indices):
        small = 0x10 + n if with_small and n < 200 else None
        out.append(Instrument(index, rng.getrandbits(64) | (1 << 40), rng.getrandbits(64),
                              small))
    return out


def random_rule(rng, center=1000 * 3, spread=300):
    short = rng.random() < 0.3
    return T.rule_entry(
        buy_en=rng.random() < 0.6,
        sell_en=rng.random() < 0.6,
        spread_en=rng.random() < 0.25,
        buy_limit=center + rng.randint(-spread, spread),
        sell_limit=center + rng.randint(-spread, spread),
        max_spread=rng.randint(0, 2 * spread),
        min_qty=rng.choice([0, 0, 10, 50]),
        order_qty=rng.choice([1, 25, 100, 0xFFFFFFFF]),
        buy_tmpl=TMPL_SHORT_BUY if short else TMPL_BUY,
        sell_tmpl=TMPL_SHORT_SELL if short else TMPL_SELL,
    )


def always_rule(buy=True, sell=False, order_qty=10, short=False):
    """A rule that fires on every message that sets the side it trades."""
    return T.rule_entry(buy_en=buy, sell_en=sell, buy_limit=(1 << 63) - 1, sell_limit=-(1 << 63),
                        min_qty=0, order_qty=order_qty,
                        buy_tmpl=TMPL_SHORT_BUY if short else TMPL_BUY,
                        sell_tmpl=TMPL_SHORT_SELL if short else TMPL_SELL)


async def standard(env, instruments, rules, feeds=(FEED_A, FEED_B, FEED_C)):
    """Program the standard feeds, every instrument's keys and the rules in both banks."""
    feed_objs = [Feed(**f) for f in feeds]
    keys = []
    for instr in instruments:
        keys += instr.keys()
    await env.setup_main(feed_objs, keys, rules)
    return feed_objs


async def send_checked(env, frame, **kwargs):
    """Send one frame, then compare every touched instrument with the model."""
    rx = env.send(frame, **kwargs)
    await env.wait_verdict(rx)
    if rx.outcome is not None:
        await env.check_state(env.touched(rx.outcome))
    return rx


def random_message(rng, instr, space=SPACE_A, price_center=1000, allow_long=False):
    kind = rng.random()
    px = price_center + rng.randint(-150, 150)
    value = instr.value_a if space == SPACE_A else instr.value_b
    if kind < 0.45:
        return F.quote(value, px - rng.randint(0, 20), rng.randint(0, 300),
                       px + rng.randint(0, 20), rng.randint(0, 300))
    if kind < 0.65:
        return F.trade(value, px, rng.randint(1, 500))
    if kind < 0.85:
        code = rng.choice([F.SIDE_BID, F.SIDE_ASK, F.SIDE_BID, F.SIDE_ASK, 0x1234])
        return F.side_msg(value, code, px, rng.randint(0, 300))
    if kind < 0.93 and instr.small is not None and space == SPACE_A:
        return F.bid8(instr.small, px)
    if allow_long and kind < 0.96:
        return F.long_quote(value, px, rng.randint(0, 300))
    return F.heartbeat()
