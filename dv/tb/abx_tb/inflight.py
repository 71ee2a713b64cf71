import cocotb
from cocotb.triggers import ClockCycles

from .env import REG_CPL_PROD, REG_RING, RING_HEAD, RING_STRIDE


class DispatchWatch:
    """Samples RING_HEAD of every ring and then CPL_PROD, so a job seen dispatched in the
    head reads and a record slot seen unpublished in the last read were both true at the
    cycle that read returned (jobs leave the block in dispatch order)."""

    def __init__(self, env, rings=(0, 1, 2, 3), every=8):
        self.env = env
        self.rings = rings
        self.every = every
        self.samples = []
        self.stopped = False
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        env = self.env
        while not self.stopped:
            heads = {}
            for ring in self.rings:
                heads[ring] = await env.read(REG_RING + RING_STRIDE * ring + RING_HEAD)
            published = await env.read(REG_CPL_PROD)
            self.samples.append({"cycle": env.cycles.now, "heads": heads, "published": published})
            await ClockCycles(env.dut.clk, self.every)

    async def stop(self):
        self.stopped = True
        await self.task

    def in_flight_with(self, job, earliest):
        """Cycles of samples in which job (ring, index) was dispatched and the record of the
        job at dispatch position earliest was not yet published."""
        return [s["cycle"] for s in self.samples
                if s["heads"][job.ring] > job.index and s["published"] <= earliest]
