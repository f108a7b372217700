#!/usr/bin/env python3
"""Scenarios, build and runs of the tracking pipeline bench."""
import fcntl
import hashlib
import os
import random
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, os.path.join(ROOT, "dv", "scripts"))

import trkpipe_check  # noqa: E402

E1, E5A = 0, 1
RUN_SECONDS = 2.5
TICK_HZ = 24_000_000


def chan_line(chan, band, cn0, doppler, *, loss=0.0, rate=-0.8, init_err=3.0, code_err=0.05,
              phase=20, sec_offset=0, seed=1, start=1000):
    return (f"CHAN {chan} {band} {cn0:.2f} {loss:.2f} {doppler:.3f} {rate:.3f} {init_err:.3f} "
            f"{code_err:.4f} {phase} {sec_offset} {seed} {start}")


def cfg_line(chan, band, ti_target, *, coast=30, pll3=0, dll2=0, sync_max=3):
    if band == E1:
        offsets = (8, 4, -4, -8)
    else:
        offsets = (0, 8, -8, 0)
    return f"CFG {chan} {ti_target} {coast} {pll3} {dll2} {sync_max} " + " ".join(map(str, offsets))


def scenario_mixed(seed, build):
    """Directed features on eight channels: E1 sync through the complement,
    E5a sync at rotation 80, E1 and E5a at long T_I, a fade into a coast and
    two past the coast limit into reacquisition (E1 with an acquisition load
    by the testbench, E5a with a handover request), a stop, restarts in pull-in and in a
    long window with stale dumps after them, saturated and blanked dumps."""
    rng = random.Random(seed)
    lines = []

    def add(chan, band, ti, **kw):
        cfg = {k: kw.pop(k) for k in ("coast", "pll3", "dll2", "sync_max") if k in kw}
        lines.append(chan_line(chan, band, kw.pop("cn0", 45.0), kw.pop("doppler", 2000.0),
                               seed=seed * 16 + chan, **kw))
        lines.append(cfg_line(chan, band, ti, **cfg))

    add(0, E1, 7, phase=180, sec_offset=17, sync_max=3)
    add(1, E1, rng.randrange(2, 8), phase=10, sec_offset=rng.randrange(25), pll3=1,
        doppler=-1500.0, cn0=42.0)
    lines.append("FADE 1 1.00 1.00 35.0")
    lines.append("ACQLOAD 1")
    add(2, E5A, 7, phase=0, sec_offset=0, sync_max=10, cn0=45.0)
    add(3, E5A, rng.randrange(1, 8), phase=180, sec_offset=80, sync_max=10, dll2=1, cn0=40.0,
        doppler=300.0)
    add(4, E1, 4, phase=0, sec_offset=3, cn0=45.0)
    lines.append("FADE 4 1.20 0.20 25.0")
    add(5, E5A, 3, phase=45, sync_max=10, cn0=44.0, doppler=-2500.0)
    lines.append("RESTART 5 60 1200.0")
    lines.append("STOP 5 2300")
    lines.append("STALE 5 61")
    add(6, E1, 5, phase=-30, sec_offset=9, cn0=44.0, start=1000 + 9000)
    lines.append("RESTART 6 150 -800.0")
    lines.append("STALE 6 151")
    add(7, E5A, 2, phase=90, sync_max=10, cn0=38.0, start=1000 + 500)
    lines.append("SAT 7 400")
    lines.append("FADE 7 0.90 1.00 35.0")
    lines.append(f"RUN {int(RUN_SECONDS * TICK_HZ)} 70 3")
    return lines


def scenario_random(seed, build):
    """Random bands, C/N0, Doppler, secondary phases and T_I targets, all
    channels started in one tick so their dumps meet."""
    rng = random.Random(seed * 7 + 3)
    lines = []
    for chan in range(8):
        band = rng.choice((E1, E5A))
        lines.append(chan_line(
            chan, band, rng.uniform(36.0, 48.0), rng.uniform(-4000.0, 4000.0),
            rate=rng.uniform(-1.0, 1.0), init_err=rng.uniform(-5.0, 5.0),
            code_err=rng.uniform(-0.2, 0.2), phase=rng.randrange(-180, 180),
            sec_offset=rng.randrange(25) if band == E1 else 0, seed=seed * 32 + chan,
            start=1000))
        lines.append(cfg_line(chan, band, rng.randrange(8), pll3=rng.randrange(2),
                              dll2=rng.randrange(2), sync_max=3 if band == E1 else 10))
    lines.append(f"RUN {int(RUN_SECONDS * TICK_HZ)} 50 0")
    return lines


def scenario_replay(seed, build):
    """The random run's logged dumps again, open loop, with other gaps and
    command back-pressure. Every transaction must come out as in the live run."""
    source = os.path.join(build, "random")
    lines = []
    with open(os.path.join(source, "scenario.txt")) as f:
        for line in f:
            fields = line.split()
            if fields and fields[0] == "CHAN":
                lines.append(f"BAND {fields[1]} {fields[2]}")
            elif fields and fields[0] == "CFG":
                lines.append(line.strip())
    lines.append(f"REPLAY {os.path.join(source, 'trkpipe.log')}")
    lines.append("RUN 0 35 6")
    return lines


DUMP_MAX = (1 << 23) - 1
CORNER_VALUES = (0, 1, -1, DUMP_MAX, -DUMP_MAX, 1 << 22, -(1 << 22), 4095, -4096)


def corner_dump(rng):
    """Tap values at the ends of the 24-bit range, on the axes and diagonals,
    zero vectors and small random ones."""
    kind = rng.randrange(6)
    if kind == 0:
        return (0, 0)
    if kind == 1:
        value = rng.choice(CORNER_VALUES)
        return rng.choice(((value, 0), (0, value), (value, value), (value, -value)))
    if kind == 2:
        return (rng.choice(CORNER_VALUES), rng.choice(CORNER_VALUES))
    scale = 1 << rng.randrange(24)
    return (rng.randrange(-scale + 1, scale), rng.randrange(-scale + 1, scale))


def scenario_corners(seed, build):
    """Synthetic dumps, replayed open loop, on one E1 and one E5a channel. A
    clean strong prompt that follows the secondary code first brings the
    channel to sync and track, so the extreme and degenerate taps and half
    prompts that follow meet the four-quadrant discriminator. A restart, a
    stale dump and a saturated one come later."""
    rng = random.Random(seed * 11 + 5)
    folder = os.path.join(build, "corners")
    os.makedirs(folder, exist_ok=True)
    path = os.path.join(folder, "dumps.txt")
    plans = {0: (E1, 96000, 25, 358451, 183073214), 1: (E5A, 24000, 100, -200000, 1830730000)}
    clean = {E1: 60, E5A: 140}
    with open(path, "w") as f:
        for chan, (band, epoch, sec_len, carr, code) in plans.items():
            sec_code = [rng.randrange(2) for _ in range(sec_len)]
            gen, tick = 1, 5000 + chan * 700
            for n in range(clean[band] + 200):
                first = 1 if n in (0, clean[band] + 120) else 0
                if first and n:
                    gen += 1
                tick += epoch
                chip = sec_code[n % sec_len]
                if n < clean[band]:
                    sign = -1 if chip else 1
                    prompt = (sign * 2_000_000, sign * 20_000)
                    side = (sign * 1_000_000, sign * 10_000)
                    taps = [side, side, prompt, side, side, (3000, -2000), (1500, -900)]
                    half = (prompt[0] // 2, prompt[1] // 2)
                else:
                    taps = [corner_dump(rng) for _ in range(7)]
                    half = corner_dump(rng)
                fields = [chan, gen, first, band, tick, chip, n % sec_len,
                          rng.choice((0, 0, 17, (1 << 17) - 1)), int(n == clean[band] + 30),
                          carr, code]
                for tap in taps:
                    fields += list(tap)
                fields += list(half)
                f.write("DUMP " + " ".join(map(str, fields)) + "\n")
                if n == clean[band] + 140:
                    fields[1], fields[2] = gen - 1, 0
                    f.write("DUMP " + " ".join(map(str, fields)) + "\n")
    lines = ["BAND 0 0", "BAND 1 1", cfg_line(0, E1, 7, sync_max=3),
             cfg_line(1, E5A, 7, sync_max=10, pll3=1, dll2=1), f"REPLAY {path}",
             "RUN 0 60 2"]
    return lines


SCENARIOS = {"mixed": scenario_mixed, "random": scenario_random, "replay": scenario_replay,
             "corners": scenario_corners}

SOURCES = [
    "rtl/pkg/kg_pkg.sv", "rtl/common/kg_ram_sp.sv", "dv/tb/trkpipe/tb_trkpipe.sv",
    "dv/tb/trk/trk_signal.cpp", "dv/tb/trk/trk_scint.cpp", "dv/scripts/trkpipe_run.py",
]


def rtl_files():
    files = []
    for flist in ("rtl/trk/kg_cohdisc.f", "rtl/trk/kg_trk.f"):
        with open(os.path.join(ROOT, flist)) as f:
            files += [line.strip() for line in f if line.strip() and not line.startswith("#")]
    return files


def stamp(seed, flags):
    digest = hashlib.sha256(f"{seed} {flags}".encode())
    for path in SOURCES + rtl_files():
        with open(os.path.join(ROOT, path), "rb") as f:
            digest.update(f.read())
    return digest.hexdigest()


def sim(build, seed):
    """Builds and runs every scenario once per source state. The caller holds
    the folder's lock."""
    os.makedirs(build, exist_ok=True)
    verilator = os.environ.get("VERILATOR", "verilator")
    flags = os.environ.get("VL_TEST_FLAGS", "")
    run_flags = os.environ.get("VL_RUN_FLAGS", "")
    key = stamp(seed, flags + run_flags)
    stamp_path = os.path.join(build, "sim.stamp")
    if os.path.exists(stamp_path) and open(stamp_path).read() == key:
        print("trkpipe: logs are up to date")
        return
    if os.path.exists(stamp_path):
        os.remove(stamp_path)
    sources = ["rtl/pkg/kg_pkg.sv", "rtl/common/kg_ram_sp.sv"] + rtl_files() + [
        "dv/tb/trkpipe/tb_trkpipe.sv", "dv/tb/trk/trk_signal.cpp", "dv/tb/trk/trk_scint.cpp"]
    cmd = ([verilator] + flags.split() +
           ["--Mdir", os.path.join(build, "obj"), "--top-module", "tb_trkpipe"] +
           [os.path.join(ROOT, s) for s in sources])
    subprocess.run(cmd, check=True, cwd=ROOT, stdout=subprocess.DEVNULL)
    for name, make in SCENARIOS.items():
        folder = os.path.join(build, name)
        os.makedirs(folder, exist_ok=True)
        scen = os.path.join(folder, "scenario.txt")
        with open(scen, "w") as f:
            f.write("\n".join(make(seed, build)) + "\n")
        log = os.path.join(folder, "trkpipe.log")
        if os.path.exists(log):
            os.remove(log)
        with open(os.path.join(folder, "sim.out"), "w") as out:
            subprocess.run([os.path.join(build, "obj", "Vtb_trkpipe")] + run_flags.split() +
                           [f"+scenario={scen}", f"+log={log}"], check=True, stdout=out,
                           stderr=subprocess.STDOUT)
        print(f"trkpipe: ran {name}")
    with open(stamp_path, "w") as f:
        f.write(key)


def locked(build, action):
    """The tests share one build and one set of logs, and run_suite starts
    them in parallel, so each holds the folder's lock from the build to the
    end of its check."""
    os.makedirs(build, exist_ok=True)
    with open(os.path.join(build, "sim.lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        return action()


def main(argv):
    if len(argv) == 3 and argv[0] == "sim":
        locked(argv[1], lambda: sim(argv[1], int(argv[2])))
        return 0
    if len(argv) == 4 and argv[0] == "test":
        kind, build, seed = argv[1], argv[2], int(argv[3])
        logs = [os.path.join(build, name, "trkpipe.log") for name in SCENARIOS]

        def run():
            sim(build, seed)
            return trkpipe_check.run(kind, logs)
        return locked(build, run)
    if len(argv) == 3 and argv[0] == "check":
        logs = [os.path.join(argv[2], name, "trkpipe.log") for name in SCENARIOS]
        return locked(argv[2], lambda: trkpipe_check.run(argv[1], logs))
    print("usage: trkpipe_run.py sim <build> <seed> | test <check> <build> <seed> | "
          "check <check> <build>, with <check> one of coh, disc, loop, verdict")
    return 2


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
