"""Risk gate top-level environment at the layout sizes, for the synthesized netlist."""

from model import amb_net
from model.amb_rg_model import KEY0, KEY1, MASK64, RgModel, bits
from model import amb_rg_model as M
from tb.rg_env import KEY_SPACE, RgEnv

# Sizes the netlist was synthesized at (RG_INSTR_AW_PNR and RG_SESSION_AW_PNR in syn/Makefile)
INSTR_AW = 8
INSTRUMENTS = 1 << INSTR_AW
SESSIONS = 8

# Each key RAM holds a quarter of the instrument count in buckets of four ways
BUCKET_MASK = INSTRUMENTS // 4 - 1


class GateRgModel(RgModel):
    """The gate model with the instrument tables cut to INSTRUMENTS rows. Table indices
    are not range-checked against the smaller sizes, so tests keep to rows that exist."""

    def reset(self, cycle):
        super().reset(cycle)

        # The initialization sweep takes one cycle per instrument row
        self.init_done_cycle = int(cycle) + INSTRUMENTS

    def lookup(self, key72, cycle):
        value = key72 & MASK64
        space = (key72 >> 64) & 0xFF
        for table, t in ((KEY0, 0), (KEY1, 1)):
            bucket = amb_net.bucket(t, self.regs["seed"][t], key72) & BUCKET_MASK
            for way in range(4):
                entry = self._timeline_entry(self.keys[table].get(bucket * 4 + way), cycle - 1)
                if entry is None:
                    continue
                if (entry >> 127) & 1 and (entry & MASK64) == value \
                        and bits(entry, 64, 8) == space:
                    return bits(entry, 96, 12)
        return None


class GateRgEnv(RgEnv):
    def __init__(self, dut, watchdog_cycles=100000):
        super().__init__(dut, delay=14, watchdog_cycles=watchdog_cycles)
        self.model = GateRgModel(delay=self.delay)

    async def setup(self, sessions=None, **kwargs):
        assert sessions is not None and max(sessions) < SESSIONS, "sessions past the layout size"
        await super().setup(sessions=sessions, **kwargs)

    async def add_key(self, value, index, space=KEY_SPACE):
        assert index < INSTRUMENTS, "instrument %d past the layout size" % index
        key = (space << 64) | value
        bucket = amb_net.bucket(0, self.model.regs["seed"][0], key) & BUCKET_MASK
        way = self.key_ways.get(bucket, 0)
        assert way < 4, "test keys fill bucket %d" % bucket
        self.key_ways[bucket] = way + 1
        await self.table_write(KEY0, bucket * 4 + way, M.key_entry(value, space, index))
