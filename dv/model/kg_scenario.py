"""Engine test case: stimulus written for the testbench and replayed through the model."""

import os

import numpy as np

from kg_codes import CodeMemory, e1_word_address, sec_word_address, bits_to_words
from kg_engine import EngineModel
from kg_types import (CMD_PORTS, CMD_START, CMD_STOP, CMD_TAPSET, CorrCfg, NcoCmd, Sample,
                      TICK_MASK, ApplyDelay, corr_cfg_of)

# Host port of kg_code_mem: word addresses of the three tables
CODE_BASE = 0x0000
SEC_BASE = 0x2000
TAPS_BASE = 0x2100


def host_code_address(word_address):
    return CODE_BASE + word_address


def host_sec_address(word_address):
    return SEC_BASE + word_address


def host_taps_address(index):
    return TAPS_BASE + index


def host_taps_word(taps_a, taps_b):
    return (taps_b << 16) | taps_a


class Scenario:
    def __init__(self, name, num_ticks, num_chan=8, tick_base=0, sample_phase=0):
        self.name = name
        self.num_ticks = num_ticks
        self.num_chan = num_chan
        self.tick_base = tick_base
        self.sample_phase = sample_phase
        self.memory = CodeMemory()
        self.mem_writes = []        # (tick, addr, data)
        self.cfg_writes = []        # (tick, chan, cfg)
        self.commands = []          # (tick, port, cmd)
        self.snaps = []             # (tick, snap tick stamp)
        self.probe_reqs = []        # (tick, chan, probe tick stamp)
        self.resets = []            # (tick, cycles)
        self.ready_percent = []     # (tick, percent)
        self.samples = None
        self.reset_rules = False
        self.prep_waits = []        # loads and starts that may wait for their preparation
        self.expected_runs = []     # (tick, chan, gen) of runs whose first dump must arrive
        self.resume_midtick = False

    def stamp(self, tick):
        return (self.tick_base + tick) & TICK_MASK

    # Memory
    def load_e1(self, tick, code_slot, pilot, bits):
        self.memory.write_e1(code_slot, pilot, bits)
        for word, value in enumerate(bits_to_words(bits)):
            self.mem_writes.append((tick, host_code_address(e1_word_address(code_slot, pilot, word)),
                                    value))

    def load_sec(self, tick, code_slot, data, bits):
        self.memory.write_sec(code_slot, data, bits)
        for word, value in enumerate(bits_to_words(bits)):
            self.mem_writes.append((tick, host_sec_address(sec_word_address(code_slot, data, word)),
                                    value))

    def load_taps(self, tick, index, taps_a, taps_b):
        self.memory.set_taps(index, taps_a, taps_b)
        self.mem_writes.append((tick, host_taps_address(index), host_taps_word(taps_a, taps_b)))

    def configure(self, tick, chan, cfg):
        self.cfg_writes.append((tick, chan, dict(cfg)))

    # Commands
    def command(self, tick, port, cmd):
        full = {field[0]: 0 for field in NcoCmd.fields}
        full["nco"] = {}
        full["code"] = {}
        full.update(cmd)
        # The model sees each field exactly as the bus carries it (signed slews wrap)
        full = NcoCmd.unpack(NcoCmd.pack(full))
        self.commands.append((tick, CMD_PORTS.index(port), full))
        return full

    def start(self, tick, chan, nco, code, apply_tick=None):
        if apply_tick is None:
            apply_tick = self.stamp(tick + ApplyDelay)
        return self.command(tick, "host", {"op": CMD_START, "src": 3, "chan": chan,
                                           "apply_tick": apply_tick, "nco": dict(nco),
                                           "code": dict(code)})

    def tap_set(self, tick, chan, gen, tap_set, apply_tick, port="lock"):
        return self.command(tick, port, {"op": CMD_TAPSET, "src": 1, "chan": chan, "gen": gen,
                                         "apply_tick": apply_tick & TICK_MASK,
                                         "tap_set": tap_set})

    def stop(self, tick, chan, apply_tick=None):
        if apply_tick is None:
            apply_tick = self.stamp(tick + ApplyDelay)
        return self.command(tick, "host", {"op": CMD_STOP, "src": 3, "chan": chan,
                                           "apply_tick": apply_tick})

    def snapshot(self, tick, snap_tick):
        self.snaps.append((tick, snap_tick & TICK_MASK))

    def probe(self, tick, chan, probe_tick):
        self.probe_reqs.append((tick, chan, probe_tick & TICK_MASK))

    def reset(self, tick, cycles):
        self.resets.append((tick, cycles))

    def backpressure(self, tick, percent):
        self.ready_percent.append((tick, percent))

    def order(self):
        """Requests in the order the testbench presents them."""
        self.commands.sort(key=lambda entry: entry[0])
        self.probe_reqs.sort(key=lambda entry: entry[0])
        self.snaps.sort(key=lambda entry: entry[0])

    # Testbench files
    def write(self, folder):
        self.order()
        os.makedirs(folder, exist_ok=True)
        with open(os.path.join(folder, "samples.hex"), "w") as out:
            s = self.samples
            words = []
            for key in ("e1", "e5a"):
                i = np.asarray(s[key + "_i"], dtype=np.int64) & 15
                q = np.asarray(s[key + "_q"], dtype=np.int64) & 15
                b = np.asarray(s[key + "_blank"], dtype=np.int64) & 1
                words.append((i << 5) | (q << 1) | b)
            combined = (words[0] << Sample.width) | words[1]
            out.write("\n".join(format(int(v), "05x") for v in combined))
            out.write("\n")
        lines = []
        for tick, addr, data in self.mem_writes:
            lines.append((tick, 0, "M %x %x" % (addr, data)))
        for tick, chan, cfg in self.cfg_writes:
            lines.append((tick, 1, "F %d %x" % (chan, CorrCfg.pack(corr_cfg_of(cfg)))))
        for tick, percent in self.ready_percent:
            lines.append((tick, 2, "B %d" % percent))
        for tick, port, cmd in self.commands:
            lines.append((tick, 3, "C %d %x" % (port, NcoCmd.pack(cmd))))
        for tick, snap_tick in self.snaps:
            lines.append((tick, 4, "S %x" % snap_tick))
        for tick, chan, probe_tick in self.probe_reqs:
            lines.append((tick, 5, "P %d %x" % (chan, probe_tick)))
        for tick, cycles in self.resets:
            lines.append((tick, 6, "R %d" % cycles))
        lines.sort(key=lambda line: (line[0], line[1]))
        with open(os.path.join(folder, "events.txt"), "w") as out:
            out.write("%d %x %d %d\n" % (self.num_ticks, self.tick_base, self.sample_phase,
                                          int(self.resume_midtick)))
            for tick, _, text in lines:
                out.write("%d %s\n" % (tick, text))
            out.write("%d E\n" % self.num_ticks)

    # Model
    def run_model(self, arrivals=None, resets=None, prep_applied=None):
        """arrivals: the sample before whose apply check each command (in self.commands order)
        sits in its pending register; without it each command lands one tick after its issue.
        prep_applied: for loads that wait for their preparation, the sample at which each
        applied, by command index."""
        model = EngineModel(self.num_chan, self.memory, self.tick_base)
        events = []
        for tick, chan, cfg in self.cfg_writes:
            events.append((tick, "cfg", {"chan": chan, "cfg": cfg}))
        for index, (tick, port, cmd) in enumerate(self.commands):
            landed = tick + 1 if arrivals is None else arrivals[index]
            if landed is None:
                continue
            if prep_applied and index in prep_applied:
                cmd = dict(cmd, prep_applied=prep_applied[index])
            events.append((landed, "arrive", cmd))
        for tick, snap_tick in self.snaps:
            events.append((self._absolute(tick, snap_tick), "snap", None))
        for tick, chan, probe_tick in self.probe_reqs:
            events.append((self._absolute(tick, probe_tick), "probe", {"chan": chan}))
        for tick in (resets if resets is not None else [t for t, _ in self.resets]):
            events.append((tick, "reset", None))
        model.run(self.samples, events, self.num_ticks)
        return model

    def _absolute(self, tick, stamp):
        return tick + (((stamp - self.stamp(tick)) + (1 << 31)) & TICK_MASK) - (1 << 31)
