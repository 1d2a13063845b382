"""Causal floating-point model of the receiver chain of the test build, the
reference of target (b)."""

import math

import numpy as np
from scipy.signal import lfilter

import menkib_float as mf

LANES = 4
BEAT = 2 * LANES
BLOCK = 64
BLOCK_BEATS = BLOCK // LANES

# acquisition: loss of signal clears after two good windows, the timing loop
# takes two lock windows, and frame lock is taken on average one and a half
# superframes into FRAME
LOS_BEATS = 136
TIMING_BEATS = 2048
CMA_BLOCKS = 64
FOE_BLOCKS = 256
RDE_BLOCKS = 64
FRAME_BLOCKS = 98
DD_BLOCKS = 64

# ingress loops at the reset values, loop delays in beats
DC_SHIFT = 10
IQ_SHIFT = 9
AGC_SHIFT = 6
AGC_TARGET = 0.5
DC_DELAY = 4
IQ_DELAY = 14
GAIN_DELAY = 13
SAMPLE_ONE = 256

# timing loop, in word steps of 2^-32 of the sample rate
KP_SHIFT = 4
KI_SHIFT = 13
TED_DELAY = 31
ACQUIRE_BEATS = 1024
FILTER_SHIFT = 8
SLIP_STEP = 2.0**15
WORD_LIMIT = 2.0**23
WORD_STEP = 2.0**-32
ERROR_SCALE = 2.0**24

# Steps through the record are no longer than the loop delays, so every value
# a step uses was formed in an earlier step: the gain loops use the beats 12
# back and the timing loop the words 31 back.
CHUNK = GAIN_DELAY - 1
TIMING_CHUNK = TED_DELAY
PAD = 16

# equalizer and adaptation
TAPS = 15
CENTRE_OFFSET = 1
MU = 1024 / 2**20
MU_DD = 1024 / 2**20
CMA_RADIUS = {mf.QPSK: 1.0, mf.QAM16: 338 / 256}
RDE_RADII = np.array([51, 256, 461]) / 256
EQ_UPDATE_BLOCKS = 3
DD_UPDATE_BLOCKS = 8

# The last beat of block j reaches the adaptation on the CPR stream 82 clocks
# after it leaves the equalizer, while block j + 6 is at the equalizer output,
# so the mode of that block decides whether its DD error is used.
DD_ARRIVAL_BLOCKS = 6

# frequency-offset estimator
FOE_SHIFT = 12
FOE_DELAY = 33


def schedule(modulation):
    """First block of CMA, of the running frequency-offset estimator, of RDE,
    of DD and of LOCKED."""
    cma = -(-(LOS_BEATS + TIMING_BEATS) // BLOCK_BEATS)
    foe = cma + CMA_BLOCKS
    rde = foe + FOE_BLOCKS
    dd = rde + (RDE_BLOCKS if modulation == mf.QAM16 else 0) + FRAME_BLOCKS
    return {"cma": cma, "foe": foe, "rde": rde, "dd": dd, "locked": dd + DD_BLOCKS}


def interpolate(padded, positions):
    """Cubic Lagrange interpolation of every rail at fractional sample
    positions. padded holds PAD zero samples before and after the record."""
    positions = np.clip(positions, 1 - PAD, padded.shape[1] - 2 * PAD - 3)
    base = np.floor(positions).astype(np.int64)
    mu = positions - base
    below, above = mu + 1, mu - 1
    weights = np.stack([-mu * above * (mu - 2), 3 * below * above * (mu - 2),
                        -3 * below * mu * (mu - 2), below * mu * above]) / 6
    points = padded[:, base + (PAD + np.arange(-1, 3))[:, None]]
    return np.einsum("rkn,kn->rn", points, weights)


def leaky_matrix(shift, count):
    """Weights that run v ← (1 − 2^−shift)·v + x over count inputs at once:
    the outputs are x @ weights + v·powers."""
    keep = 1.0 - 2.0**-shift
    steps = np.arange(count)
    weights = np.tril(keep ** np.maximum(steps[:, None] - steps[None, :], 0))
    return weights.T.copy(), keep ** (steps + 1)


def ingress(rails):
    """DC removal, Gram-Schmidt and gain per polarization. rails is (4,
    samples) as XI, XQ, YI, YQ in ADC codes. Returns X and Y in units of the
    ingress output, 0.5 per sample at the power target."""
    beats = rails.shape[1] // BEAT
    beats -= beats % CHUNK
    y = np.asarray(rails[:, : beats * BEAT], float).reshape(4, beats, BEAT)

    # DC mean before each beat's update, frozen until loss of signal clears
    step = 2.0**-DC_SHIFT
    mean = np.zeros((4, beats + 1))
    mean[:, LOS_BEATS + 1 :] = lfilter([step], [1.0, step - 1.0], y[:, LOS_BEATS:].sum(axis=2) / BEAT, axis=1)
    d = y - mean[:, np.maximum(np.arange(beats) - DC_DELAY + 1, 0), None]

    # Gram-Schmidt and gain, updated from the beats IQ_DELAY and GAIN_DELAY
    # back, with the reset values held ahead of the first beat
    i_in, q_in = d[0::2] / SAMPLE_ONE, d[1::2] / SAMPLE_ONE
    correlation = np.zeros((2, IQ_DELAY + beats))
    balance = np.ones((2, IQ_DELAY + beats))
    gain = np.ones((2, IQ_DELAY + beats))
    out = np.zeros((2, beats, BEAT), complex)
    iq_step = 2.0 ** -(1 + IQ_SHIFT) / BEAT
    agc_step = 2.0**-AGC_SHIFT
    for first in range(0, beats, CHUNK):
        last = first + CHUNK
        c = correlation[:, first : first + CHUNK, None]
        g = balance[:, first + 1 : last + 1, None]
        a = gain[:, first + 1 : last + 1, None]
        i_out = a * i_in[:, first:last]
        q_out = a * g * (q_in[:, first:last] - c * i_in[:, first:last])
        out[:, first:last] = i_out + 1j * q_out
        power = (i_out * i_out + q_out * q_out).sum(axis=2) / BEAT
        updates = np.stack([
            iq_step * np.copysign(q_out, i_out + 0.0).sum(axis=2),
            iq_step * (np.abs(i_out) - np.abs(q_out)).sum(axis=2),
            agc_step * a[..., 0] * np.where(power > 2 * AGC_TARGET, -AGC_TARGET, AGC_TARGET - power)])
        if first < LOS_BEATS:
            updates *= np.arange(first, last) >= LOS_BEATS
        updates = np.cumsum(updates, axis=2)
        now = IQ_DELAY - 1 + first
        correlation[:, now + 1 : now + CHUNK + 1] = correlation[:, now, None] + updates[0]
        balance[:, now + 1 : now + CHUNK + 1] = balance[:, now, None] + updates[1]
        gain[:, now + 1 : now + CHUNK + 1] = gain[:, now, None] + updates[2]
    return out.reshape(2, -1)


def timing(samples):
    """Gardner timing recovery through an interpolator. Returns the samples
    with the symbol strobes on the even ones and the strobe delay in symbols at
    the start of every beat."""
    beats = samples.shape[1] // BEAT
    beats -= beats % TIMING_CHUNK
    padded = np.zeros((2, samples.shape[1] + 2 * PAD), complex)
    padded[:, PAD:-PAD] = samples
    out = np.zeros((2, 2 + beats * BEAT), complex)
    delay = np.zeros(beats + 1)
    word = np.zeros(beats + TED_DELAY)
    lanes = np.arange(BEAT)
    weights, powers = leaky_matrix(FILTER_SHIFT, TIMING_CHUNK)
    integrator = 0.0
    filtered = np.zeros(2)
    negative = False
    pending_slip = 0.0

    for first in range(0, beats, TIMING_CHUNK):
        chunk = np.arange(first, first + TIMING_CHUNK)
        running = chunk >= LOS_BEATS

        # strobe delay set by the words of TED_DELAY beats before, one sample
        # behind the input as in the ingress deskew at zero settings
        delay[chunk + 1] = delay[first] - LANES * WORD_STEP * np.cumsum(word[chunk])
        ramp = delay[chunk, None] + (delay[chunk + 1] - delay[chunk])[:, None] * lanes / BEAT
        positions = (chunk[:, None] * BEAT + lanes - 1 + 2 * ramp).ravel()
        out[:, 2 + first * BEAT : 2 + (first + TIMING_CHUNK) * BEAT] = interpolate(padded, positions)
        if not running.any():
            continue

        # Gardner error and eye contrast of every beat
        stream = out[:, first * BEAT : 2 + (first + TIMING_CHUNK) * BEAT]
        strobe = stream[:, 2::2]
        gardner = np.real(stream[:, 1:-1:2] * np.conj(strobe - stream[:, 0:-2:2]))
        contrast = np.abs(strobe) ** 2 - np.abs(stream[:, 3::2]) ** 2
        terms = np.stack([gardner, contrast]).sum(axis=1).reshape(2, TIMING_CHUNK, LANES).sum(axis=2) * running
        error = terms[0]

        # loop filter with the acquisition gains and the slip step
        acquiring = running & (chunk < LOS_BEATS + ACQUIRE_BEATS)
        proportional = error * ERROR_SCALE * 2.0 ** (acquiring - KP_SHIFT)
        increment = error * ERROR_SCALE * 2.0 ** (2 * acquiring - KI_SHIFT)
        error_filtered, eye_filtered = terms / BEAT @ weights + filtered[:, None] * powers
        filtered = np.array([error_filtered[-1], eye_filtered[-1]])
        now_negative = error_filtered < 0
        changed = now_negative != np.concatenate(([negative], now_negative[:-1]))
        slips = np.where(acquiring & (eye_filtered < 0) & changed, np.where(now_negative, 1.0, -1.0), 0.0)
        increment = increment + SLIP_STEP * np.concatenate(([pending_slip], slips[:-1]))
        negative, pending_slip = bool(now_negative[-1]), float(slips[-1])
        path = integrator + np.cumsum(increment)
        integrator = float(path[-1])
        word[chunk + TED_DELAY] = np.clip(proportional + path, -WORD_LIMIT, WORD_LIMIT)

    return out[:, 2:], delay


def half_band_seed():
    """The adaptation's reseed: 181/256 at the centre and round(362/(πd))/256
    at odd distance d, alternating in sign, in the real parts of h_xx and
    h_yy."""
    centre = TAPS // 2
    taps = np.zeros((2, 2, TAPS), complex)
    for n in range(TAPS):
        d = abs(n - centre)
        if d == 0:
            value = 181
        elif d % 2:
            value = round(362 / (math.pi * d)) * (-1) ** ((d - 1) // 2)
        else:
            value = 0
        taps[0, 0, n] = taps[1, 1, n] = value / 256
    return taps


def blind_error(modulation, mode, y):
    """CMA or RDE error y·(|y|² − R)."""
    power = np.abs(y) ** 2
    if mode == "rde" and modulation == mf.QAM16:
        middle = (RDE_RADII[:-1] + RDE_RADII[1:]) / 2
        radius = RDE_RADII[np.searchsorted(middle, power, side="right")]
    else:
        radius = CMA_RADIUS[modulation]
    return y * (power - radius)


class CarrierRecovery:
    """Tentative pass and forgetting-factor estimate per polarization, run on
    consecutive spans of whole sub-blocks. A span needs the nine symbols
    of input after its end."""

    def __init__(self, modulation, alpha, window, symbols):
        self.modulation = modulation
        self.window = window
        self.weights = (alpha ** np.arange(1, window + 1))[::-1]
        self.terms = np.zeros((2, symbols), complex)
        self.theta = None
        self.turns = np.zeros(2)

    def run(self, u, first, count):
        """z and the phasor V̂ of symbols first .. first + count − 1."""
        r = u[:, first : first + count]
        low = max(first - mf.WINDOW_BEFORE, 0)
        part = u[:, low : first + count + mf.WINDOW_AFTER]
        fourth = part**4
        if self.modulation == mf.QAM16:
            power = np.abs(part) ** 2
            fourth = np.where((power < mf.RING_INNER_BELOW) | (power > mf.RING_OUTER_ABOVE), fourth, 0)
        cumulative = np.concatenate((np.zeros((2, 1)), np.cumsum(fourth, axis=1)), axis=1)
        centres = first + mf.SUB_BLOCK * np.arange(count // mf.SUB_BLOCK)
        sums = (cumulative[:, centres + mf.WINDOW_AFTER + 1 - low]
                - cumulative[:, np.maximum(centres - mf.WINDOW_BEFORE, 0) - low])

        # reference angle unwrapped by quarter turns across the spans
        angles = np.mod(np.angle(-sums), 2 * math.pi) / 4
        before = angles[:, :1] if self.theta is None else self.theta[:, None]
        jumps = np.diff(np.concatenate((before, angles), axis=1), axis=1)
        counts = self.turns[:, None] + np.cumsum((jumps < -math.pi / 4).astype(int) - (jumps > math.pi / 4), axis=1)
        self.theta, self.turns = angles[:, -1], np.mod(counts[:, -1], 4)
        reference = np.repeat(np.exp(1j * (angles + counts * math.pi / 2)), mf.SUB_BLOCK, axis=1)
        tentative = mf.map_symbols(self.modulation, mf.slice_words(self.modulation, r * np.conj(reference)))
        self.terms[:, first : first + count] = r * np.conj(tentative)

        # V(k) over the terms of k − L .. k − 1
        history = self.terms[:, max(first - self.window, 0) : first + count]
        history = np.concatenate((np.zeros((2, self.window + count - history.shape[1])), history), axis=1)
        estimate = np.einsum("pkl,l->pk", np.lib.stride_tricks.sliding_window_view(history, self.window, axis=1)[:, :count],
                             self.weights)
        magnitude = np.abs(estimate)
        phasor = np.where(magnitude > 0, estimate / np.where(magnitude > 0, magnitude, 1.0), 1.0)
        return r * np.conj(phasor), phasor


def back_end(modulation, x, alpha, window):
    """Equalizer, adaptation, frequency offset and carrier recovery. A blind
    update of block j reaches block j + EQ_UPDATE_BLOCKS, and a DD update,
    whose error the carrier recovery gives one block later, reaches block
    j + DD_UPDATE_BLOCKS, so that many blocks less one are equalized together.
    Returns the carrier recovery output z of every symbol that has one."""
    plan = schedule(modulation)
    blocks = x.shape[1] // 2 // BLOCK
    symbols = blocks * BLOCK
    padded = np.concatenate((np.zeros((2, TAPS)), x), axis=1)
    windows = np.lib.stride_tricks.sliding_window_view(padded, TAPS, axis=1)[:, CENTRE_OFFSET + 1 :: 2, ::-1]
    taps = half_band_seed()
    changes = {}
    y = np.zeros((2, symbols), complex)
    u = np.zeros((2, symbols), complex)
    nco = np.zeros(symbols)
    z = np.zeros((2, symbols), complex)
    estimate = np.zeros(blocks * BLOCK_BEATS)
    recovery = CarrierRecovery(modulation, alpha, window, symbols)
    lanes = np.arange(LANES)

    def mode_of(block):
        if block < plan["cma"]:
            return "frozen"
        if block >= plan["dd"]:
            return "dd"
        return "rde" if block >= plan["rde"] and modulation == mf.QAM16 else "cma"

    average = 0j
    last_symbol = np.zeros(2, complex)
    step = 0.0
    phase = 0.0
    recovered = 0

    foe_filters = {}
    first_block = 0
    while first_block < blocks:
        blind = any(mode_of(block) in ("cma", "rde") for block in range(first_block, first_block + EQ_UPDATE_BLOCKS + 1))
        group = min(EQ_UPDATE_BLOCKS if blind else DD_UPDATE_BLOCKS - 1, blocks - first_block)
        group_beats = group * BLOCK_BEATS
        if group not in foe_filters:
            foe_filters[group] = leaky_matrix(FOE_SHIFT, group_beats)
        foe_weights, foe_powers = foe_filters[group]
        span = slice(first_block * BLOCK, (first_block + group) * BLOCK)
        samples = windows[:, span].reshape(2, group, BLOCK, TAPS)

        # equalizer, each block with the taps it would have
        bank = []
        for block in range(first_block, first_block + group):
            for change in changes.pop(block, []):
                taps = taps - change
            bank.append(taps)
        out = np.einsum("gabn,bgkn->agk", np.array(bank), samples)
        y[:, span] = out.reshape(2, -1)

        # CMA and RDE
        for index in range(group):
            block = first_block + index
            mode = mode_of(block)
            if mode in ("cma", "rde"):
                error = blind_error(modulation, mode, out[:, index])
                changes.setdefault(block + EQ_UPDATE_BLOCKS, []).append(
                    MU * np.einsum("ak,bkn->abn", error, np.conj(samples[:, index])))

        # frequency-offset estimator and NCO
        out = y[:, span]
        chain = np.concatenate((last_symbol[:, None], out), axis=1)
        last_symbol = out[:, -1]
        used = np.ones(out.shape, bool)
        if modulation == mf.QAM16:
            power = np.abs(chain) ** 2
            ring = (power < mf.FOE_INNER_BELOW) | ((power >= mf.FOE_OUTER_FROM) & (power < mf.FOE_OUTER_BELOW))
            used = ring[:, 1:] & ring[:, :-1]
        if first_block == 0:
            used[:, 0] = False
        fourth = np.where(used, (chain[:, 1:] * np.conj(chain[:, :-1])) ** 4, 0).sum(axis=0)
        sums = fourth.reshape(group_beats, LANES).sum(axis=1)
        averages = sums.real @ foe_weights + 1j * (sums.imag @ foe_weights) + average * foe_powers
        average = averages[-1]
        beats = first_block * BLOCK_BEATS + np.arange(group_beats)
        estimate[beats] = np.angle(averages) / (8 * math.pi)
        steps = np.where(beats >= plan["foe"] * BLOCK_BEATS, estimate[np.maximum(beats - FOE_DELAY, 0)], step)
        step = float(steps[-1])
        starts = phase + LANES * np.concatenate(([0.0], np.cumsum(steps)[:-1]))
        phase = float(np.mod(starts[-1] + LANES * step, 1.0))
        nco[span] = (starts[:, None] + lanes * steps[:, None]).ravel()
        u[:, span] = out * np.exp(-2j * math.pi * nco[span])

        # carrier recovery up to the block whose tentative window is complete
        first_block += group
        end = span.stop - BLOCK
        if end <= recovered:
            continue
        current = slice(recovered, end)
        corrected, phasor = recovery.run(u, recovered, end - recovered)
        z[:, current] = corrected

        # DD error turned back through the carrier phasor and the NCO
        decided = mf.map_symbols(modulation, mf.slice_words(modulation, corrected))
        errors = y[:, current] - decided * phasor * np.exp(2j * math.pi * nco[current])
        for block in range(recovered // BLOCK, end // BLOCK):
            if mode_of(block + DD_ARRIVAL_BLOCKS) == "dd":
                part = slice(block * BLOCK - recovered, (block + 1) * BLOCK - recovered)
                changes.setdefault(block + DD_UPDATE_BLOCKS, []).append(
                    MU_DD * np.einsum("ak,bkn->abn", errors[:, part], np.conj(windows[:, block * BLOCK : (block + 1) * BLOCK])))
        recovered = end

    return z[:, :recovered]


def run(modulation, rails, alpha, window):
    """The whole chain. Returns z, the strobe delay in symbols per ADC beat and
    the schedule in blocks."""
    x, delay = timing(ingress(rails))
    return back_end(modulation, x, alpha, window), delay, schedule(modulation)


def symbol_time(symbol, delay):
    """Transmitted-symbol time of output symbol k less the time of ADC sample 0:
    its centre tap is on sample 2k + c − 7, which the interpolator takes one
    sample behind the ADC sample of the same index, moved by the strobe delay."""
    beat = min(symbol // LANES, delay.size - 1)
    return (2 * symbol + CENTRE_OFFSET - TAPS // 2 - 1) / 2 + delay[beat]


def bit_errors(modulation, z, symbols, expected, first_row):
    """Payload bit errors of z against the transmitted symbols (re, im, word,
    position per polarization) on the rows from first_row on, after the
    alignment, polarization order and quadrants that the preambles give.
    expected is the row of z[0] to within half a superframe."""
    reference = symbols[:, :, 0] + 1j * symbols[:, :, 1]
    words = symbols[:, :, 2].astype(int)
    positions = symbols[:, :, 3].astype(int)
    lag, swap = mf.align(z, reference.T, positions.T, expected)
    count = min(z.shape[1], reference.shape[0] - lag)
    z = z[::-1] if swap else z
    reference = reference[lag : lag + count].T
    words = words[lag : lag + count].T
    positions = positions[lag : lag + count].T
    z = mf.correct_quadrants(z[:, :count], reference, positions)
    skip = min(max(int(math.ceil(first_row)) - lag, 0), count)
    z, words = z[:, skip:], words[:, skip:]
    llrs = mf.max_log_llrs(modulation, z)
    decided = ((llrs < 0) * (1 << np.arange(mf.bits_per_symbol(modulation)))).sum(axis=-1)
    payload = words >= 0
    difference = np.where(payload, decided ^ np.maximum(words, 0), 0)
    errors = sum(int(((difference >> b) & 1).sum()) for b in range(mf.bits_per_symbol(modulation)))
    return errors, int(payload.sum()) * mf.bits_per_symbol(modulation), lag
