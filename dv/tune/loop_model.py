"""Loop gain of the rail as the compensator sees it, from the specification and the plant."""
import dataclasses
import math

import numpy as np
import scipy.linalg
import scipy.optimize

CLOCK = 425.0e6  # Hz
FINE = 32  # fine steps per clock
DUTY_FULL = 65536
A_FRAC = 20
B_FRAC = 16
K_FRAC = 12
MIX_ONE = 256
PHASE_TURN = 65536  # TUNE_FREQ and angles, 2^16 per turn

# PIPELINE, cycles
EADC_LATENCY = 4  # strobe edge to capture edge E0 in the testbench
DUTY_LAT_MAX = 16  # E0 to the duty latch, upper bound
ONTIME_LAT = 4  # duty latch to the first commit decision that uses it
COMMIT_LEAD = 4  # commit edge to the coarse cycle of the gate edge


def recip(count):
    return round(2**24 / count)


@dataclasses.dataclass
class Plant:
    """Averaged multiphase buck of the testbench with the sampling and the modulator.

    ``built`` sets the output bank (250 uF and 6 mOhm of ESR per built phase) and ``active``
    the phases that switch and the error samples per period. ``duty`` is the steady duty in
    LSB, which sets where the trailing edge lies. ``duty_latency`` is E0 to the duty latch.
    """

    built: int
    active: int
    period: int = 13600  # fine steps
    duty: float = 4500.0
    vin: float = 12.0
    l_phase: float = 150.0e-9
    dcr_phase: float = 0.5e-3
    c_phase: float = 250.0e-6
    esr_phase: float = 6.0e-3
    dt_rise: int = 136  # fine steps
    duty_latency: int = DUTY_LAT_MAX

    @property
    def sample_time(self):
        return self.period / FINE / CLOCK / self.active

    @property
    def sample_rate(self):
        return 1.0 / self.sample_time

    def injection_freq(self, tune_freq):
        return tune_freq / PHASE_TURN * self.sample_rate

    def tune_freq_for(self, freq):
        return round(freq / self.sample_rate * PHASE_TURN)

    def edge_delays(self):
        """Sample instant to the high-side turn-off that takes that sample's duty, per phase.

        Phase k's sample is its strobe at coarse(S), and the next pulses start P/N apart. A
        pulse takes the duty when its turn-off commit, COMMIT_LEAD before the turn-off's
        coarse cycle, lies ONTIME_LAT or more after the duty latch. Returns seconds.
        """
        sub = 16
        span = self.period * sub
        ontime = (int(round(self.duty)) * span) >> 16  # ton_raw in 1/16 fs, trim 0
        delays = []
        for k in range(self.active):
            start = (k * self.period * recip(self.active) + 2**19) >> 20
            strobe = (start // (FINE * sub)) * FINE * sub
            latch = strobe + (EADC_LATENCY + self.duty_latency + ONTIME_LAT) * FINE * sub
            j = 0
            while True:
                pulse = start + ((j * self.period * recip(self.active) + 2**19) >> 20)
                turn_off = pulse + sub * self.dt_rise + ontime
                commit = (turn_off // (FINE * sub) - COMMIT_LEAD) * FINE * sub
                if commit >= latch:
                    break
                j += 1
            delays.append((turn_off - strobe) / (FINE * sub) / CLOCK)
        return delays

    def state_space(self):
        """Continuous plant, state (total inductor current, capacitor voltage), input the sum
        of the active switch nodes, output the output voltage."""
        n = self.active
        inductance = self.l_phase
        resistance = self.dcr_phase
        capacitance = self.built * self.c_phase
        esr = self.esr_phase / self.built
        a = np.array([[-(resistance + n * esr) / inductance, -n / inductance],
                      [1.0 / capacitance, 0.0]])
        b = np.array([1.0 / inductance, 0.0])
        c = np.array([esr, 1.0])
        return a, b, c

    def ripple(self):
        """Peak-to-peak inductor current of one phase, A."""
        ontime = self.duty / DUTY_FULL * self.period / FINE / CLOCK
        vout = self.duty / DUTY_FULL * self.vin
        return (self.vin - vout) * ontime / self.l_phase

    def discrete(self):
        """Per-phase discrete models from duty LSB at output n to output volts at sample n.

        The duty moves one turn-off by duty*P/65536, an impulse of vin times that into the
        switch-node sum. Returns (phi, [(gamma, whole-sample delay)], c)."""
        a, b, c = self.state_space()
        ts = self.sample_time
        phi = scipy.linalg.expm(a * ts)
        area = self.vin * self.period / FINE / CLOCK / DUTY_FULL
        inputs = []
        for delay in self.edge_delays():
            whole = int(delay // ts)
            rest = delay - whole * ts
            inputs.append((scipy.linalg.expm(a * (ts - rest)) @ b * area, whole))
        return phi, inputs, c

    def response(self, freq, current=False):
        """Output mV per duty LSB at the samples, the mean over the phases' edge delays, or
        with current set the total inductor current in A per duty LSB."""
        freq = np.atleast_1d(np.asarray(freq, dtype=float))
        phi, inputs, c = self.discrete()
        if current:
            c = np.array([1.0e-3, 0.0])
        z = np.exp(2j * np.pi * freq * self.sample_time)
        total = np.zeros_like(z)
        for gamma, whole in inputs:
            for i, zi in enumerate(z):
                total[i] += c @ np.linalg.solve(zi * np.eye(2) - phi, gamma) * zi**(-whole)
        return 1000.0 * total / len(inputs)

    def transfer(self):
        """The same as polynomials in z^-1 (numerator, denominator), phases averaged."""
        phi, inputs, c = self.discrete()
        den = np.poly(phi)  # z^2 + d1 z + d2, as z^-1 polynomial 1 + d1 z^-1 + d2 z^-2
        longest = max(whole for _, whole in inputs)
        num = np.zeros(3 + longest + 1)
        for gamma, whole in inputs:
            # c adj(zI - phi) gamma = (c gamma) z + c (adj0) gamma, adj(zI-phi) = zI - phi + tr I
            first = c @ gamma
            second = c @ ((np.trace(phi) * np.eye(2) - phi) @ gamma) * -1.0
            part = np.zeros_like(num)
            part[1 + whole] += first
            part[2 + whole] += second
            num += part
        return 1000.0 * num / len(inputs), den


def comp_response(freq, a_int, b_int, sample_time):
    """Compensator, lfilter(b, [1, a1, a2, a3]) in duty LSB per mV."""
    freq = np.atleast_1d(np.asarray(freq, dtype=float))
    zinv = np.exp(-2j * np.pi * freq * sample_time)
    b = np.asarray(b_int, dtype=float) / 2**B_FRAC
    a = np.concatenate(([1.0], np.asarray(a_int, dtype=float) / 2**A_FRAC))
    return np.polyval(b[::-1], zinv) / np.polyval(a[::-1], zinv)


def loop_gain(plant, freq, a_int, b_int):
    """T(f) = -U/D: compensator times plant, with the error being reference minus output."""
    return comp_response(freq, a_int, b_int, plant.sample_time) * plant.response(freq)


def crossover(plant, a_int, b_int, low=100.0):
    """Highest frequency below Nyquist where |T| = 1, and the phase margin there (degrees)."""
    high = 0.499 * plant.sample_rate
    freq = np.logspace(math.log10(low), math.log10(high), 3000)
    magnitude = np.log(np.abs(loop_gain(plant, freq, a_int, b_int)))
    cross = np.nonzero(np.diff(np.sign(magnitude)))[0]
    if cross.size == 0:
        return None, None
    i = cross[-1]

    def level(f):
        return np.log(np.abs(loop_gain(plant, f, a_int, b_int)))[0]

    f_cross = scipy.optimize.brentq(level, freq[i], freq[i + 1], xtol=1e-3)
    return f_cross, phase_margin(plant, f_cross, a_int, b_int)


def phase_margin(plant, freq, a_int, b_int):
    """180 degrees plus the angle of T at freq, wrapped to (-180, 180]."""
    angle = np.angle(loop_gain(plant, freq, a_int, b_int), deg=True)[0] + 180.0
    return (angle + 180.0) % 360.0 - 180.0 if angle != 180.0 else 180.0


def gain_for_crossover(plant, freq, a_int, b_int):
    """Factor on the numerator that gives |T(freq)| = 1."""
    return 1.0 / abs(loop_gain(plant, freq, a_int, b_int)[0])


def pole_radius(plant, a_int, b_int):
    """Largest closed-loop pole magnitude, below 1 for a stable loop."""
    num_plant, den_plant = plant.transfer()
    b = np.asarray(b_int, dtype=float) / 2**B_FRAC
    a = np.concatenate(([1.0], np.asarray(a_int, dtype=float) / 2**A_FRAC))
    open_den = np.polymul(den_plant, a)
    open_num = np.polymul(num_plant, b)
    size = max(open_den.size, open_num.size)
    closed = np.zeros(size)
    closed[:open_den.size] += open_den
    closed[:open_num.size] += open_num
    return max(abs(np.roots(closed)))


def tuned_numerator(k, mix, b_bank0, b_bank1):
    """b[i] = sat32((K * m[i] + 2^19) >>> 20), m[i] = (256 - a) b0[i] + a b1[i]."""
    result = []
    for low, high in zip(b_bank0, b_bank1):
        m = (MIX_ONE - mix) * low + mix * high
        value = (k * m + 2**19) >> 20
        result.append(max(-2**31, min(2**31 - 1, value)))
    return result


def db(value):
    return 20.0 * math.log10(value)
