"""pyuvm layer of the top-level testbench.

A test subclasses FwTest, sets class attributes for the bench (seed, gaps, backpressure,
max_cycles, frame_path_factory, auto_polarity) and writes its stimulus and checks in
body(bench). auto_polarity, a dict of automatic polarity registers, is written to the shadows
before the body runs, so the body's first frame commit turns the feature on. FwEnv holds the
Bench of env/bench.py; run_phase starts it, runs body, drains nothing by itself, and check_phase
raises on every error the bench collected:

    @pyuvm.test()
    class test_example(FwTest):
        seed = 5

        async def body(self, bench):
            await bench.enable()
            bench.send(beats)
            await bench.drain()
            bench.check(await bench.read("CNT_FRAMES") == 3, "three frames")
"""

import os
import traceback

import cocotb
from pyuvm import uvm_component, uvm_env, uvm_test

from env.bench import Bench, BenchError
from env.polarity import arm
from model.frame_path import FramePath


def stimulus_seed(seed):
    """seed itself at suite seed 1 (--seed, SEED in the Makefile), so the default run keeps the
    listed cases, and a new seed for every other suite seed."""
    suite_seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
    return seed if suite_seed == 1 else seed + 1000 * suite_seed


class FwEnv(uvm_env):
    def build_phase(self):
        test = self.parent
        self.bench = Bench(cocotb.top, seed=test.seed, gaps=test.gaps,
                           backpressure=test.backpressure,
                           frame_path_factory=test.frame_path_factory,
                           max_cycles=test.max_cycles, name=test.get_name())


class FwCoverageCollector(uvm_component):
    """Writes the cover points of the test into the simulation folder at the end."""

    def report_phase(self):
        bench = self.parent.env.bench
        bench.coverage.flush(f"coverage_{self.parent.get_type_name()}.yml")


class FwTest(uvm_test):
    seed = 1
    seeded = False
    gaps = 0.0
    backpressure = 0.0
    max_cycles = 200_000
    frame_path_factory = FramePath
    auto_polarity = None

    def build_phase(self):
        # STIMULUS_SEED replaces the seed of every test in the run, to try a test at other seeds
        forced = os.environ.get("STIMULUS_SEED")
        if forced:
            self.seed = int(forced)
            self.logger.info(f"stimulus seed {self.seed} from STIMULUS_SEED")
        elif self.seeded:
            self.seed = stimulus_seed(type(self).seed)
        self.env = FwEnv("env", self)
        self.coverage = FwCoverageCollector("coverage", self)
        self.failure = None

    async def run_phase(self):
        self.raise_objection()
        bench = self.env.bench
        try:
            await bench.start()
            if self.auto_polarity is not None:
                await arm(bench, self.auto_polarity)
            await self.body(bench)
            if self.auto_polarity is not None:
                polarity = bench.model.frame_path.polarity
                bench.dut._log.info(f"automatic polarity: {polarity.tests} tests, "
                                    f"{polarity.flips} flips since the last reset")
                bench.check(polarity.tests > 0, "automatic polarity made no test")
        except BenchError as error:
            self.failure = error
        except Exception as error:  # a broken test body is a failure, never a pass
            self.failure = error
            bench.errors.append(f"{type(error).__name__}: {error}\n{traceback.format_exc()}")
        finally:
            self.drop_objection()

    async def body(self, bench):
        raise NotImplementedError

    def check_phase(self):
        bench = self.env.bench
        if self.failure is not None and not bench.errors:
            bench.errors.append(str(self.failure))
        if bench.errors:
            for message in bench.errors:
                self.logger.error(message)
            raise BenchError(f"{len(bench.errors)} errors, first: {bench.errors[0]}")
        if bench.scoreboard.pending():
            raise BenchError(f"{len(bench.model.beats)} beats and {len(bench.model.markers)} "
                             f"markers never left")
        self.logger.info(f"{bench.cycle} cycles, {bench.scoreboard.words_out} words and "
                         f"{len(bench.scoreboard.markers_out)} markers checked, max marker "
                         f"latency {bench.scoreboard.max_latency}")

