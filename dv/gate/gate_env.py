"""Top-level environment at the layout sizes, for the synthesized netlist."""

from model.amb_model import AmbModel
from tb import tables as T
from tb.env import Env

# Sizes the netlist was synthesized at (FEED_AW, INSTR_AW, TMPL_AW)
LAYOUT_SIZES = dict(feed_aw=3, instr_aw=8, tmpl_aw=4)


class GateEnv(Env):
    def __init__(self, dut, watchdog_cycles=200000, seed=1):
        super().__init__(dut, watchdog_cycles=watchdog_cycles, seed=seed)
        self.model = AmbModel(**LAYOUT_SIZES)
        self.n_buckets = self.model.n_buckets

    async def add_key(self, value, space, index):
        # The slot RAMs are a quarter of the instrument count deep, so the bucket is the low
        # bits of the 10-bit hash, as the model masks it
        key72 = (space << 64) | value
        for table in (0, 1):
            bucket = T.hash_bucket(table, self.seeds[table], key72) & (self.n_buckets - 1)
            assert bucket == self.model.hash_bucket(table, key72), "hash differs from model"
            for way in range(4):
                slot = (table, bucket * 4 + way)
                if slot not in self.key_slots:
                    self.key_slots[slot] = key72
                    await self.table_write(T.KEY0 + table, bucket * 4 + way,
                                           T.key_entry(value, space, index))
                    return
        raise AssertionError("no free slot for key 0x%x" % key72)


async def start_gate_env(dut, seed=1, watchdog_cycles=200000):
    env = GateEnv(dut, watchdog_cycles=watchdog_cycles, seed=seed)
    await env.start()
    await env.reset()
    return env
