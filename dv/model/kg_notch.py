"""Bit-exact model of one adaptive complex notch of kg_fe (doc/units/fe.rst, Notch filters)."""

import math

import numpy as np

DATA_W = 16
DATA_MAX = (1 << (DATA_W - 1)) - 1
DATA_MIN = -(1 << (DATA_W - 1))
Z_FRAC = 16
Z_ONE = 1 << Z_FRAC
PI_HALF = 25736
POWER_DROP = 8
WINDOW_MAX = 20
MASK32 = (1 << 32) - 1

SINE = [int(math.floor(math.sin(k * math.pi / 512) * (1 << 16) + 0.5)) for k in range(257)]


def saturate(value):
    return max(DATA_MIN, min(DATA_MAX, value))


def control_word(enable=1, freeze=0, radius_shift=4, step_shift=8, window_log2=10, depth=4,
                 out_shift=0):
    return (enable | (freeze << 1) | (radius_shift << 4) | (step_shift << 8)
            | (window_log2 << 16) | (depth << 24) | (out_shift << 29))


def decode(control):
    return {
        "enable": control & 1,
        "freeze": (control >> 1) & 1,
        "radius_shift": (control >> 4) & 15,
        "step_shift": (control >> 8) & 31,
        "window_log2": min((control >> 16) & 31, WINDOW_MAX),
        "depth": (control >> 24) & 15,
        "out_shift": (control >> 29) & 7,
    }


def zero_of(frequency):
    """Unit zero rebuilt from the phase word: table value and first-order correction."""
    quadrant = frequency >> 30
    index = (frequency >> 22) & 255
    up, down = SINE[index], SINE[256 - index]
    cos, sin = ((down, up), (-up, down), (-down, -up), (up, -down))[quadrant]
    residue = (frequency >> 6) & 0xFFFF
    phi = (residue * PI_HALF) >> 14
    return cos - ((sin * phi) >> 24), sin + ((cos * phi) >> 24)


def to_signed32(value):
    value &= MASK32
    return value - (1 << 32) if value >> 31 else value


class Notch:
    """State after reset. step() takes one sample with the control and start words that the
    notch samples with it and returns the output sample."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.frequency = 0
        self.running = 0
        self.step_word = 0
        self.z = (Z_ONE, 0)
        self.u = (0, 0)
        self.acc_in = 0
        self.acc_out = 0
        self.count = 0
        self.converged = 0
        self.converge_count = 0
        self.loss_count = 0
        self.power_in = 0
        self.power_out = 0
        self.events = 0

    def step(self, x_i, x_q, blank, control, start):
        c = decode(control)
        z_re, z_im = self.z
        u_re, u_im = self.u

        # Products and phase step
        sum_re = (z_re * u_re - z_im * u_im) >> Z_FRAC
        sum_im = (z_re * u_im + z_im * u_re) >> Z_FRAC
        if not c["enable"] or not self.running:
            self.frequency = start & MASK32
        elif not blank and not c["freeze"]:
            self.frequency = (self.frequency + self.step_word) & MASK32
        self.running = c["enable"]

        # Output
        y_i = saturate(x_i + sum_re)
        y_q = saturate(x_q + sum_im)
        if blank:
            out = (0, 0)
        elif not c["enable"]:
            out = (x_i, x_q)
        else:
            out = (saturate(y_i << c["out_shift"]), saturate(y_q << c["out_shift"]))

        # Next state
        k = c["radius_shift"]
        if not c["enable"]:
            self.u = (0, 0)
            self.step_word = 0
        elif not blank:
            self.u = ((y_i - (y_i >> k)) - x_i, (y_q - (y_q >> k)) - x_q)
            gradient = y_q * x_i - y_i * x_q
            self.step_word = (gradient >> c["step_shift"]) & MASK32
        self.z = zero_of(self.frequency)

        # Power window
        if not c["enable"]:
            self.acc_in = self.acc_out = self.count = 0
            self.converged = 0
        elif not blank:
            self.acc_in += (x_i * x_i + x_q * x_q) >> POWER_DROP
            self.acc_out += (y_i * y_i + y_q * y_q) >> POWER_DROP
            self.count += 1
            if self.count >= (1 << c["window_log2"]):
                good = (self.acc_out << c["depth"]) <= self.acc_in
                if good != self.converged:
                    self.events += 1
                    if good:
                        self.converge_count = (self.converge_count + 1) & 255
                    else:
                        self.loss_count = (self.loss_count + 1) & 255
                self.converged = int(good)
                self.power_in = (self.acc_in >> c["window_log2"]) & MASK32
                self.power_out = (self.acc_out >> c["window_log2"]) & MASK32
                self.acc_in = self.acc_out = self.count = 0
        return out

    def status(self):
        return (self.converged | (self.converge_count << 8) | (self.loss_count << 16))


def front_end(codes_i, codes_q, blank, dc_i, dc_q, notches, requantize):
    """DC removal, both notches and requantization of one band, per tick."""
    first, second = Notch(), Notch()
    out_i = np.zeros(len(codes_i), dtype=np.int64)
    out_q = np.zeros(len(codes_i), dtype=np.int64)
    for n, (c_i, c_q, b) in enumerate(zip(codes_i, codes_q, blank)):
        x_i = dc_i.wide(int(c_i), int(b)) << 4
        x_q = dc_q.wide(int(c_q), int(b)) << 4
        v = first.step(x_i, x_q, int(b), *notches[0])
        v = second.step(v[0], v[1], int(b), *notches[1])
        if not b:
            out_i[n] = requantize(v[0] >> 4)
            out_q[n] = requantize(v[1] >> 4)
    return out_i, out_q


def frequency_word(hz, rate=24e6):
    return int(round(hz / rate * (1 << 32))) & MASK32


def frequency_hz(word, rate=24e6):
    return to_signed32(word) * rate / (1 << 32)
