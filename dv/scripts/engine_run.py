#!/usr/bin/env python3
"""Engine test cases: writes a case for the testbench, and checks a testbench log against the model."""

import argparse
import os
import sys
from types import SimpleNamespace

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, HERE)

import kg_invariants  # noqa: E402
from engine_cases import CASES  # noqa: E402
from kg_types import (BAND_E1, BAND_E5A, CMD_LOAD, CMD_START, CMD_PORTS, CorrCfg, Dump, NcoCmd, ProbeRsp,  # noqa: E402
                      Prompt, TAP_DP, TAP_P, TICK_MASK, code_length)

NUM_CHAN = 8
# Longest preparation in ticks: four E5a seeks of one engine (5,128 cycles), or four E1 reads
# at the shipped arbiter bound
PREP_BOUND = {BAND_E1: 75, BAND_E5A: 1284}
RESET_MARGIN = 256
END_MARGIN = 400
MAX_REPORTED = 12

# Corner cases of the requirements that a test must reach, by counter
REQUIRED_CORNERS = {
    "engine_cmd_epoch": "nco_write_on_epoch",
    "engine_all_dump": "all_slots_dump",
    "engine_blank": "blank_straddles_dump",
    "engine_doppler_zero": "doppler_through_zero",
}


def corner_counts(sc, applied, dumps):
    """How often the array met each corner case, from the delivered dumps and the commands that
    the model found applied."""
    dump_ticks = {}
    for dump in dumps:
        dump_ticks.setdefault(dump["chan"], set()).add(dump["abs_tick"])
    counts = dict.fromkeys(REQUIRED_CORNERS.values(), 0)

    # A rate, slew or load applied on the first or the last sample of a code epoch
    for tick, chan, kind, _ in applied:
        ticks = dump_ticks.get(chan, set())
        if kind in ("rate", "slew", "load") and (tick in ticks or tick + 1 in ticks):
            counts["nco_write_on_epoch"] += 1

    # Every channel dumping in one tick
    by_tick = {}
    for dump in dumps:
        by_tick.setdefault(dump["abs_tick"], set()).add(dump["chan"])
    counts["all_slots_dump"] = sum(1 for chans in by_tick.values() if len(chans) == NUM_CHAN)

    # A blanking burst over the last sample of an epoch and the first of the next
    for dump in dumps:
        key = "e1_blank" if dump["band"] == BAND_E1 else "e5a_blank"
        blank = sc.samples.get(key) if sc.samples is not None else None
        index = dump["abs_tick"] - sc.tick_base
        if blank is not None and 1 <= index < len(blank) and blank[index - 1] and blank[index]:
            counts["blank_straddles_dump"] += 1

    # A carrier rate that changes sign, or reaches zero, with a dump of the channel after it
    rate = {}
    for tick, chan, kind, cmd in sorted(applied, key=lambda item: item[0]):
        if kind == "stop":
            rate.pop(chan, None)
            continue
        if kind not in ("rate", "load"):
            continue
        new = cmd["carr_rate"] if kind == "rate" else cmd["nco"]["carr_rate"]
        old = rate.get(chan)
        rate[chan] = new
        if old is None or kind == "load":
            continue
        crossed = (old > 0 >= new) or (old < 0 <= new)
        if crossed and any(t > tick for t in dump_ticks.get(chan, ())):
            counts["doppler_through_zero"] += 1
    return counts


def parse_log(path):
    log = {"accept": {p: [] for p in range(len(CMD_PORTS))}, "dumps": [], "prompts": [],
           "snaps": [], "probes": [], "probe_accepts": [], "events": [], "resets": [],
           "releases": [], "final": {}, "violations": [], "mem_done": [], "unaccepted": [], "widths": None, "end": None}
    with open(path) as source:
        for line in source:
            parts = line.split()
            if not parts:
                continue
            kind = parts[0]
            if kind == "W":
                log["widths"] = [int(v) for v in parts[1:]]
            elif kind == "A":
                log["accept"][int(parts[1])].append((int(parts[3]), int(parts[4])))
            elif kind == "D":
                log["dumps"].append((int(parts[1]), Dump.unpack(int(parts[3], 16))))
            elif kind == "T":
                log["prompts"].append((int(parts[1]), Prompt.unpack(int(parts[3], 16))))
            elif kind == "N":
                log["snaps"].append((int(parts[1]), ProbeRsp.unpack(int(parts[3], 16))))
            elif kind == "Q":
                log["probes"].append((int(parts[1]), ProbeRsp.unpack(int(parts[3], 16))))
            elif kind == "p":
                log["probe_accepts"].append(int(parts[1]))
            elif kind == "V":
                log["events"].append((int(parts[1]), parts[3]))
            elif kind == "R":
                log["resets"].append(int(parts[1]))
            elif kind == "r":
                log["releases"].append(int(parts[1]))
            elif kind == "Z":
                log["final"][int(parts[1])] = (int(parts[2]), int(parts[3]))
            elif kind == "U":
                log["unaccepted"].append((int(parts[1]), int(parts[2])))
            elif kind == "END":
                log["end"] = int(parts[1])
            elif kind == "H":
                pass
            elif kind == "h":
                log["mem_done"].append(int(parts[1]))
            elif kind == "X":
                log["violations"].append((int(parts[1]), " ".join(parts[3:])))
            else:
                raise ValueError("unparsed testbench log line: %s" % line.strip())
    return log


def landing_sample(tick, phase, slot, load, capture_phase):
    """First sample whose apply check sees the command in its pending register. A command
    accepted in cycle t is on the bus in t+1 and is written from there in the slot's c2 or c3
    (c3 only for a load), so it is in the register from the next cycle. Slot s compares its
    pending registers in c0, which for sample n is its first phase-s cycle after the capture of
    sample n in cycle 4n + capture_phase."""
    cycle = 4 * tick + phase + 1
    allowed = {(slot + 3) % 4} if load else {(slot + 2) % 4, (slot + 3) % 4}
    while cycle % 4 not in allowed:
        cycle += 1
    visible = cycle + 1
    delay = (slot - capture_phase - 1) % 4 + 1
    sample = (visible - capture_phase - delay + 3) // 4
    return max(sample, 0)


def absolute(stamp, near, base):
    return near + (((stamp - ((base + near) & TICK_MASK)) + (1 << 31)) & TICK_MASK) - (1 << 31)


def describe(dump):
    return "chan %d gen %d tick %d" % (dump["chan"], dump["gen"], dump["tick"])


def diff_fields(expected, observed, prefix=""):
    out = []
    for key, value in expected.items():
        if key == "abs_tick":
            continue
        seen = observed.get(key)
        if isinstance(value, dict):
            out += diff_fields(value, seen, prefix + key + ".")
        elif isinstance(value, list):
            for index, item in enumerate(value):
                out += diff_fields(item, seen[index], "%s%s[%d]." % (prefix, key, index))
        elif value != seen:
            out.append("%s%s expected %s observed %s" % (prefix, key, value, seen))
    return out


def check(name, seed, folder):
    sc = CASES[name](seed)
    sc.order()
    log = parse_log(os.path.join(folder, "tb_log.txt"))
    errors = []
    notes = []

    widths = [NcoCmd.width, CorrCfg.width, Dump.width, ProbeRsp.width, Prompt.width]
    if log["widths"] != widths:
        errors.append("struct widths in the testbench %s differ from the model's %s"
                      % (log["widths"], widths))
    sim_log = os.path.join(folder, "sim.log")
    if not os.path.exists(sim_log):
        errors.append("no simulation log %s" % sim_log)
    else:
        with open(sim_log) as source:
            failures = [line.strip() for line in source if "%Error" in line]
        if failures:
            errors.append("%d assertion or simulation errors, first: %s" % (len(failures), failures[0]))
    if log["end"] is None:
        errors.append("testbench log has no END line (simulation did not finish)")
    # Port rules in reset fail the reset test. Elsewhere they only concern the reset at time zero
    # and are reported without failing, so that one fault does not hide the datapath results.
    seen_rules = {}
    for tick, rule in log["violations"]:
        seen_rules.setdefault(rule, []).append(tick)
    for rule, ticks in seen_rules.items():
        text = "testbench assertion: %s (%d cycles, first at tick %d)" % (rule, len(ticks), ticks[0])
        if "in reset" in rule and not sc.reset_rules:
            notes.append("not failing this test (see engine_reset): " + text)
        else:
            errors.append(text)
    for port, count in log["unaccepted"]:
        errors.append("%d command(s) never accepted on the %s port" % (count, CMD_PORTS[port]))

    # Acceptance tick of every command, in the order the testbench presented them
    arrivals = [None] * len(sc.commands)
    per_port = {p: 0 for p in range(len(CMD_PORTS))}
    for index in range(len(sc.commands)):
        port, cmd = sc.commands[index][1], sc.commands[index][2]
        accepted = log["accept"][port]
        if per_port[port] < len(accepted):
            tick, phase = accepted[per_port[port]]
            arrivals[index] = landing_sample(tick, phase, cmd["chan"] % 4,
                                             cmd["op"] in (CMD_LOAD, CMD_START),
                                             max(sc.sample_phase, 0))
        per_port[port] += 1
    resets = [tick + 1 for tick in log["resets"]]

    # The code memory must be loaded before the first command lands, or the slots read old words
    first_command = min((t for t in arrivals if t is not None), default=None)
    if log["mem_done"] and first_command is not None and log["mem_done"][0] >= first_command:
        errors.append("testbench: code memory writes still running at tick %d, after the first "
                      "command at tick %d" % (log["mem_done"][0], first_command))

    # Probes are placed at the tick their response names
    probe_ticks = [absolute(rsp["tick"], tick, sc.tick_base) for tick, rsp in log["probes"]]
    if len(probe_ticks) != len(sc.probe_reqs):
        errors.append("%d probe responses for %d requests" % (len(probe_ticks), len(sc.probe_reqs)))
    for index, (tick, chan, stamp) in enumerate(sc.probe_reqs):
        if index < len(probe_ticks):
            asked = absolute(stamp, tick, sc.tick_base)
            used = probe_ticks[index]
            accepted = log["probe_accepts"][index] if index < len(log["probe_accepts"]) else None
            late_limit = max(asked, accepted + 16 if accepted is not None else asked)
            if not asked <= used <= late_limit:
                errors.append("probe %d asked for tick %d, answered for tick %d" % (index, asked, used))
    saved = sc.probe_reqs
    sc.probe_reqs = [(t, c, sc.stamp(probe_ticks[i]) if i < len(probe_ticks) else s)
                     for i, (t, c, s) in enumerate(saved)]
    prep_applied = prep_apply_ticks(sc, arrivals, resets, log, errors)
    model = sc.run_model(arrivals, resets, prep_applied)
    sc.probe_reqs = saved

    def optional(dump):
        tick = dump["abs_tick"]
        if tick > sc.num_ticks - END_MARGIN:
            return True
        return any(r - RESET_MARGIN <= tick <= r for r in resets)

    # Dumps per channel, none lost, duplicated or changed
    observed = {c: [] for c in range(NUM_CHAN)}
    for tick, dump in log["dumps"]:
        dump["abs_tick"] = absolute(dump["tick"], tick, sc.tick_base)
        dump["seen_tick"] = tick
        observed[dump["chan"]].append(dump)
    expected = {c: [d for d in model.dumps if d["chan"] == c] for c in range(NUM_CHAN)}
    matched = 0
    for chan in range(NUM_CHAN):
        seen = observed[chan]
        want = expected[chan]
        i = j = 0
        while i < len(want) or j < len(seen):
            if i < len(want) and (j >= len(seen) or seen[j]["abs_tick"] != want[i]["abs_tick"]):
                if optional(want[i]):
                    i += 1
                    continue
                if j >= len(seen) or seen[j]["abs_tick"] > want[i]["abs_tick"]:
                    errors.append("missing dump: %s" % describe(want[i]))
                    i += 1
                    continue
            if i >= len(want) or seen[j]["abs_tick"] < want[i]["abs_tick"]:
                errors.append("unexpected dump: %s" % describe(seen[j]))
                j += 1
                continue
            difference = diff_fields(want[i], seen[j])
            if difference:
                errors.append("dump %s differs: %s" % (describe(want[i]), "; ".join(difference[:6])))
            else:
                matched += 1
            length = code_length(want[i]["band"])
            budget = (length << 32) // max(want[i]["code_rate"], 1) + 1
            if seen[j]["seen_tick"] - want[i]["abs_tick"] > budget:
                errors.append("dump %s drained %d ticks after its epoch end"
                              % (describe(want[i]), seen[j]["seen_tick"] - want[i]["abs_tick"]))
            i += 1
            j += 1

    # Runs the case requires to begin
    for tick, chan, gen in sc.expected_runs:
        def begun(dumps):
            return any(d["gen"] == gen and d["first"] and d["abs_tick"] > tick for d in dumps)
        if not begun(expected[chan]):
            errors.append("chan %d: the model has no first dump of generation %d after tick %d"
                          % (chan, gen, tick))
        elif not begun(observed[chan]):
            errors.append("chan %d: the start or load issued at tick %d never applied (no first "
                          "dump of generation %d)" % (chan, tick, gen))

    # Prompts: one per drained dump with its pilot and data prompt
    prompts = {c: [p for _, p in log["prompts"] if p["chan"] == c] for c in range(NUM_CHAN)}
    for chan in range(NUM_CHAN):
        want = [{"chan": d["chan"], "gen": d["gen"], "tick": d["tick"], "sec_chip": d["sec_chip"],
                 "pilot": d["taps"][TAP_P], "data": d["taps"][TAP_DP]} for d in observed[chan]]
        if len(want) != len(prompts[chan]):
            errors.append("chan %d: %d prompts for %d dumps" % (chan, len(prompts[chan]), len(want)))
        for index, (expected_prompt, seen) in enumerate(zip(want, prompts[chan])):
            difference = diff_fields(expected_prompt, seen)
            if difference:
                errors.append("chan %d prompt %d differs: %s" % (chan, index, "; ".join(difference[:4])))

    # Snapshots, one response per channel in channel order. A read-out that a reset cuts may
    # stop after any channel.
    snaps = list(log["snaps"])
    position = 0
    for number, group in enumerate(model.snapshots):
        snap_tick = absolute(group[0]["tick"], sc.num_ticks // 2, sc.tick_base)
        cut = next((r for r in resets if snap_tick - 8 <= r <= snap_tick + 8), None)
        taken = []
        while len(taken) < NUM_CHAN and position < len(snaps):
            if cut is not None and snaps[position][0] >= cut:
                break
            taken.append(snaps[position][1])
            position += 1
        if len(taken) < NUM_CHAN and cut is None:
            errors.append("snapshot %d: %d responses, expected %d" % (number, len(taken), NUM_CHAN))
        for chan, response in enumerate(taken):
            errors += ["snapshot %d chan %d: %s" % (number, chan, d)
                       for d in compare_probe(group[chan], response)]
    if position < len(snaps):
        errors.append("%d snapshot responses beyond the requested ones" % (len(snaps) - position))
    for index, want in enumerate(model.probes):
        if index < len(log["probes"]):
            errors += ["probe %d chan %d: %s" % (index, want["chan"], d)
                       for d in compare_probe(want, log["probes"][index][1])]

    # Event counts
    late = sum(1 for _, bits in log["events"] if bits[0] == "1")
    stale = sum(1 for _, bits in log["events"] if bits[1] == "1")
    overrun = sum(1 for _, bits in log["events"] if bits[2] == "1")
    sat_events = sum(1 for _, bits in log["events"] if bits[3] == "1")
    if late != model.late_count:
        errors.append("late-command events: %d, expected %d" % (late, model.late_count))
    if stale != model.stale_count:
        errors.append("stale-generation events: %d, expected %d" % (stale, model.stale_count))
    if overrun:
        errors.append("%d overrun events within the drain budget" % overrun)
    model_sat = sum(d["sat"] for d in model.dumps)
    if sat_events != model_sat:
        errors.append("saturation events: %d, expected %d" % (sat_events, model_sat))

    # Final activity and generation
    for chan in range(NUM_CHAN):
        slot = model.slots[chan]
        if chan in log["final"] and log["final"][chan] != (int(slot.active), slot.gen):
            errors.append("chan %d ends active %d gen %d, expected active %d gen %d"
                          % ((chan,) + log["final"][chan] + (int(slot.active), slot.gen)))

    if not model.dumps:
        errors.append("the case produced no dumps, so nothing was compared")

    # The invariants on the model's run and on what the array delivered, with the commands that
    # the model found applied
    problems = kg_invariants.check(model, model.cfg, sc.num_ticks)
    errors += ["model invariant: %s" % p for p in problems]
    responses = [rsp for _, rsp in log["snaps"]]
    delivered = SimpleNamespace(
        applied=model.applied, log=model.log, stamp=model.stamp,
        dumps=[d for c in range(NUM_CHAN) for d in observed[c]],
        snapshots=[responses[i:i + NUM_CHAN] for i in range(0, len(responses) - NUM_CHAN + 1, NUM_CHAN)],
        probes=[rsp for _, rsp in log["probes"]])
    problems = kg_invariants.check(delivered, model.cfg, sc.num_ticks)
    errors += ["invariant on the array's output: %s" % p for p in problems]

    corners = corner_counts(sc, model.applied, delivered.dumps)
    notes.append("corner cases: " + ", ".join("%s %d" % item for item in corners.items()))
    required = REQUIRED_CORNERS.get(name)
    if required and corners[required] == 0:
        errors.append("corner case %s never occurred" % required)

    notes.append("%d dumps matched, %d expected, %d observed, %d snapshots, %d probes, "
                 "late %d, stale %d, sat dumps %d"
                 % (matched, len(model.dumps), len(log["dumps"]), len(model.snapshots),
                    len(model.probes), model.late_count, model.stale_count,
                    sum(d["sat"] for d in model.dumps)))
    return errors, notes


def prep_apply_ticks(sc, arrivals, resets, log, errors):
    """Sample at which each load or start that may wait for its preparation applied. The model
    first applies it where it landed (or at its tick), and the shift of its first dump in the
    array's output gives the sample that the array took. The shift must lie within the
    preparation bound, and the rerun model must then match every dump bit for bit."""
    if not sc.prep_waits:
        return None
    model = sc.run_model(arrivals, resets)
    index_of = {id(cmd): index for index, (_, _, cmd) in enumerate(sc.commands)}
    applied = {}
    for cmd in sc.prep_waits:
        index = index_of[id(cmd)]
        chan = cmd["chan"]
        landed = arrivals[index]
        ticks = [t for t, _, kind, c in model.applied if kind == "load" and c is cmd]
        if landed is None or not ticks:
            errors.append("chan %d: the load or start issued at tick %d is not applied by the "
                          "model" % (chan, sc.commands[index][0]))
            continue
        want = [d for d in model.dumps if d["chan"] == chan and d["abs_tick"] > ticks[0]]
        if not want:
            errors.append("chan %d: the run loaded at tick %d has no dump in the model"
                          % (chan, ticks[0]))
            continue
        gen = want[0]["gen"]
        seen = sorted(absolute(d["tick"], t, sc.tick_base) for t, d in log["dumps"]
                      if d["chan"] == chan and d["gen"] == gen and d["first"])
        seen = [t for t in seen if t > landed]
        if not seen:
            errors.append("chan %d: the load or start that landed at tick %d never applied (no "
                          "first dump of generation %d)" % (chan, landed, gen))
            continue
        at = ticks[0] + seen[0] - want[0]["abs_tick"]
        due = absolute(cmd["apply_tick"], landed, sc.tick_base)
        latest = max(due, landed + PREP_BOUND[cmd["code"]["band"]])
        if not max(landed, due) <= at <= latest:
            errors.append("chan %d: the load or start that landed at tick %d (apply tick %d) "
                          "applied at tick %d, outside %d to %d" % (chan, landed, due, at,
                                                                   max(landed, due), latest))
        applied[index] = at
    return applied


def compare_probe(want, seen):
    out = []
    for key in ("chan", "gen", "active", "band", "tap_set", "tick"):
        if want[key] != seen[key]:
            out.append("%s expected %s observed %s" % (key, want[key], seen[key]))
    # An inactive slot keeps the state it stopped with, which is defined once it has been loaded
    if want["active"] or want["kept"]:
        out += diff_fields(want["nco"], seen["nco"], "nco.")
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("action", choices=("gen", "check", "model"))
    parser.add_argument("name", choices=sorted(CASES))
    parser.add_argument("--dir", required=False)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    if args.action == "gen":
        CASES[args.name](args.seed).write(args.dir)
        return 0
    if args.action == "model":
        sc = CASES[args.name](args.seed)
        model = sc.run_model([t for t, _, _ in sc.commands])
        problems = kg_invariants.check(model, model.cfg, sc.num_ticks)
        for problem in problems[:MAX_REPORTED]:
            print("FAIL", problem)
        print("%s model: %d dumps, %d snapshots, %d probes, %d invariant violations"
              % (args.name, len(model.dumps), len(model.snapshots), len(model.probes), len(problems)))
        return 1 if problems or not model.dumps else 0
    errors, notes = check(args.name, args.seed, args.dir)
    for note in notes:
        print(note)
    for error in errors[:MAX_REPORTED]:
        print("FAIL", error)
    if len(errors) > MAX_REPORTED:
        print("... %d more" % (len(errors) - MAX_REPORTED))
    print("%s: %s" % (args.name, "FAIL" if errors else "PASS"))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
