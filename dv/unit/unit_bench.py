import random
from collections import deque

import cocotb
from cocotb.triggers import RisingEdge


class Cycles:
    def __init__(self, clk):
        self.clk = clk
        self.now = 0

    async def run(self):
        while True:
            await RisingEdge(self.clk)
            self.now += 1


async def watchdog(clk, cycles, label):
    for _ in range(cycles):
        await RisingEdge(clk)
    raise AssertionError(f"{label}: watchdog after {cycles} cycles")


class Source:
    """Valid/ready source: holds valid and data until ready, random gaps between items."""

    def __init__(self, clk, valid, ready, data, rng, gap=0.0, taken=None):
        self.clk, self.valid, self.ready, self.data = clk, valid, ready, data
        self.rng, self.gap, self.taken = rng, gap, taken
        self.queue = deque()
        self.current = None
        self.valid.value = 0

    def send(self, item, word, on_taken=None):
        self.queue.append((item, word, on_taken))

    @property
    def idle(self):
        return self.current is None and not self.queue

    async def run(self):
        while True:
            await RisingEdge(self.clk)
            if self.current is not None and int(self.ready.value):
                item, _, on_taken = self.current
                self.current = None
                if on_taken:
                    on_taken(item)
                if self.taken:
                    self.taken(item)
            if self.current is None and self.queue and self.rng.random() >= self.gap:
                self.current = self.queue.popleft()
                self.data.value = self.current[1]
            self.valid.value = 1 if self.current is not None else 0


class Sink:
    """Valid/ready sink with a random ready."""

    def __init__(self, clk, valid, ready, data, rng, ready_fraction=1.0, received=None):
        self.clk, self.valid, self.ready, self.data = clk, valid, ready, data
        self.rng, self.ready_fraction, self.received = rng, ready_fraction, received
        self.driven = 0
        self.ready.value = 0
        self.active = lambda: True

    async def run(self):
        while True:
            await RisingEdge(self.clk)
            if self.driven and int(self.valid.value) and self.active():
                self.received(int(self.data.value))
            self.driven = 1 if self.rng.random() < self.ready_fraction else 0
            self.ready.value = self.driven


def seeded(seed, name):
    return random.Random(f"{seed}:{name}")


def start(*coroutines):
    return [cocotb.start_soon(coroutine) for coroutine in coroutines]
