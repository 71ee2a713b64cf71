import cocotb

from .env import TestFailure


class JobFeeder:
    """Keeps depth jobs posted on ring 0 ahead of their completion records until stopped, so
    that a measuring window always sees back-to-back work and little is left after it.

    post(index) places and posts job index without the doorbell and returns the job. check(job)
    runs on each job as its record is matched (the model's record by default), and wait(count)
    fetches the records."""

    def __init__(self, env, post, depth, check=None, wait=None):
        self.env = env
        self.post = post
        self.depth = depth
        self.check = check or env.check_record
        self.wait = wait or env.wait_records
        self.jobs = []
        self.done = 0
        self.stopped = False
        self.task = cocotb.start_soon(self._run())

    @classmethod
    def from_descriptors(cls, env, make, depth):
        """A feeder that posts the descriptor make(index) returns as it stands."""
        return cls(env, lambda index: env.post(0, make(index)), depth)

    async def _run(self):
        env = self.env
        while True:
            posted = False
            while not self.stopped and len(self.jobs) - self.done < self.depth:
                self.jobs.append(self.post(len(self.jobs)))
                posted = True
            if posted:
                await env.doorbell(0)
            if self.stopped and self.done == len(self.jobs):
                return
            for record in await self.wait(1):
                self.check(env.match(record))
                self.done += 1

    def raise_failure(self):
        """Raise the feeder's own failure, such as a record that matches no job."""
        if self.task.done():
            self.task.result()

    async def first_done(self, limit):
        start = self.env.cycles.now
        while self.done < 1:
            await self.env.wait_cycles(50)
            self.raise_failure()
            if self.env.cycles.now - start > limit:
                raise TestFailure(f"no job completed in {limit} cycles")

    async def finish(self):
        self.stopped = True
        await self.task
        return self.jobs
