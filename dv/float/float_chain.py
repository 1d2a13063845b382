"""Causal floating-point model of the receiver chain, the reference of
target (b)."""

import math

import numpy as np
from scipy.signal import lfilter

import menkib_float as mf

BLOCK = 64
PAD = 16

# acquisition lengths, FRAME at the mean time to a frame lock of one and a
# half superframes
CMA_BLOCKS = 64
FOE_BLOCKS = 384
RDE_BLOCKS = 64
FRAME_BLOCKS = 98
DD_BLOCKS = 64

# ingress at the reset values
IQ_SHIFT = 9
AGC_SHIFT = 6
AGC_TARGET = 0.5
SAMPLE_ONE = 256

# timing loop, in word steps of 2^-32 of the sample rate
ACQUIRE_BEATS = 1024
SLIP_STEP = 2.0**15
WORD_LIMIT = 2.0**23
WORD_STEP = 2.0**-32
ERROR_SCALE = 2.0**24

# offset estimate of the shifted seed
SEED_LANES = 4
SEED_LAG = 27

CMA_RADIUS = {mf.QPSK: 1.0, mf.QAM16: 338 / 256}
RDE_RADII = np.array([51, 256, 461]) / 256


class Build:
    """Settings and delays of one build, from its chapters. Delays of the
    ingress and timing loops are in beats, those of the adaptation in
    64-symbol blocks."""

    def __init__(self, lanes):
        if lanes not in (4, 16, 64):
            raise ValueError(f"no build of {lanes} lanes")
        pick = lambda test, small, large: {4: test, 16: small, 64: large}[lanes]
        self.lanes = lanes
        self.beat = 2 * lanes
        self.block_beats = BLOCK // lanes
        n = int(math.log2(self.beat))

        # loss of signal clears after two good windows
        self.los_beats = pick(136, 42, 20)
        self.dc_shift = pick(10, 8, 6)
        self.dc_delay = n + 1
        self.iq_delay = 11 + n
        self.gain_delay = 10 + n

        self.kp_shift, self.ki_shift = pick((4, 13), (7, 15), (11, 19))
        self.ted_delay = 28 + n
        self.filter_shift = 11 - n
        self.timing_beats = 2 * pick(1024, 512, 256)

        self.taps = pick(15, 9, 15)
        self.centre_offset = (self.taps - 1) // 2 % 2
        self.grad_lanes = pick(4, 16, 16)
        self.mu = pick(1024, 512, 1024) / 2**20
        self.mu_dd = pick(1024, 512, 512) / 2**20
        self.blind_delay = pick(3, 9, 30)
        self.dd_delay = pick(8, 31, 129)

        # The last beat of a block reaches the adaptation on the CPR stream
        # this many clocks after it leaves the equalizer, and the mode of the
        # block then at the equalizer output decides whether its DD error is
        # used.
        arrival = pick(82, 89, 97)
        self.dd_arrival = (self.block_beats - 1 + arrival) // self.block_beats

        # seed_shift starts CMA from the seed moved to the offset that the
        # lag-one autocorrelation of the equalizer input gives over TIMING, as
        # the block does. reshape, which the block does not do, replaces the
        # taps by the seed moved to the frequency-offset estimate when RDE starts.
        self.seed_shift = True
        self.reshape = False
        # Turn of the seed orientation (0 diagonal, 1 real, 2 complex
        # rotation by 45 degrees), which acquisition advances after a failed
        # attempt. seed_choice starts the turn from the orientation whose
        # first row has the smallest fourth moment over its squared power in
        # TIMING, summed over the last fourth_lanes lanes as the block does,
        # and without it the turn is the orientation.
        self.seed_orientation = 0
        self.seed_choice = True
        self.fourth_lanes = pick(4, 4, 16)

        self.foe_shift = pick(12, 10, 8)
        # an estimate reaches the step 31 + K beats later, 2^K pairs a beat
        self.foe_delay = 31 + pick(3, 4, 6)

    def schedule(self, modulation):
        """First block of CMA, of the running frequency-offset estimator, of
        RDE, of DD and of LOCKED."""
        cma = -(-(self.los_beats + self.timing_beats) // self.block_beats)
        foe = cma + CMA_BLOCKS
        rde = foe + FOE_BLOCKS
        dd = rde + (RDE_BLOCKS if modulation == mf.QAM16 else 0) + FRAME_BLOCKS
        return {"cma": cma, "foe": foe, "rde": rde, "dd": dd, "locked": dd + DD_BLOCKS}


def interpolate(padded, positions):
    """Cubic Lagrange interpolation of every row at fractional sample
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


def ingress(build, rails):
    """DC removal, Gram-Schmidt and gain per polarization. rails is (4,
    samples) as XI, XQ, YI, YQ in ADC codes. Returns X and Y in units of the
    ingress output, 0.5 per sample at the power target."""
    beat = build.beat
    chunk_beats = build.gain_delay - 1
    beats = rails.shape[1] // beat
    beats -= beats % chunk_beats
    y = np.asarray(rails[:, : beats * beat], float).reshape(4, beats, beat)

    # DC mean before each beat's update, frozen until loss of signal clears
    step = 2.0**-build.dc_shift
    mean = np.zeros((4, beats + 1))
    start = build.los_beats
    mean[:, start + 1 :] = lfilter([step], [1.0, step - 1.0], y[:, start:].sum(axis=2) / beat, axis=1)
    d = y - mean[:, np.maximum(np.arange(beats) - build.dc_delay + 1, 0), None]

    # Gram-Schmidt and gain, updated from the beats iq_delay and gain_delay
    # back, with the reset values held ahead of the first beat. A step is one
    # beat shorter than the gain delay, so every value it uses is already
    # formed.
    i_in, q_in = d[0::2] / SAMPLE_ONE, d[1::2] / SAMPLE_ONE
    lead = build.iq_delay - 1
    correlation = np.zeros((2, lead + 1 + beats))
    balance = np.ones((2, lead + 1 + beats))
    gain = np.ones((2, lead + 1 + beats))
    out = np.zeros((2, beats, beat), complex)
    iq_step = 2.0 ** -(1 + IQ_SHIFT) / beat
    agc_step = 2.0**-AGC_SHIFT
    for first in range(0, beats, chunk_beats):
        last = first + chunk_beats
        c = correlation[:, first:last, None]
        g = balance[:, first + 1 : last + 1, None]
        a = gain[:, first + 1 : last + 1, None]
        i_out = a * i_in[:, first:last]
        q_out = a * g * (q_in[:, first:last] - c * i_in[:, first:last])
        out[:, first:last] = i_out + 1j * q_out
        power = (i_out * i_out + q_out * q_out).sum(axis=2) / beat
        updates = np.stack([
            iq_step * np.copysign(q_out, i_out + 0.0).sum(axis=2),
            iq_step * (np.abs(i_out) - np.abs(q_out)).sum(axis=2),
            agc_step * a[..., 0] * np.where(power > 2 * AGC_TARGET, -AGC_TARGET, AGC_TARGET - power)])
        if first < start:
            updates *= np.arange(first, last) >= start
        updates = np.cumsum(updates, axis=2)
        now = lead + first
        correlation[:, now + 1 : now + chunk_beats + 1] = correlation[:, now, None] + updates[0]
        balance[:, now + 1 : now + chunk_beats + 1] = balance[:, now, None] + updates[1]
        gain[:, now + 1 : now + chunk_beats + 1] = gain[:, now, None] + updates[2]
    return out.reshape(2, -1)


def timing(build, samples):
    """Gardner timing recovery through an interpolator, in steps of the loop
    delay. Returns the samples with the symbol strobes on the even ones and
    the strobe delay in symbols at the start of every beat."""
    beat, lanes, chunk_beats = build.beat, build.lanes, build.ted_delay
    beats = samples.shape[1] // beat
    beats -= beats % chunk_beats
    padded = np.zeros((2, samples.shape[1] + 2 * PAD), complex)
    padded[:, PAD:-PAD] = samples
    out = np.zeros((2, 2 + beats * beat), complex)
    delay = np.zeros(beats + 1)
    word = np.zeros(beats + build.ted_delay)
    offsets = np.arange(beat)
    weights, powers = leaky_matrix(build.filter_shift, chunk_beats)
    integrator = 0.0
    filtered = np.zeros(2)
    negative = False
    pending_slip = 0.0

    for first in range(0, beats, chunk_beats):
        chunk = np.arange(first, first + chunk_beats)
        running = chunk >= build.los_beats

        # strobe delay set by the words of ted_delay beats before, one sample
        # behind the input as in the ingress deskew at zero settings
        delay[chunk + 1] = delay[first] - lanes * WORD_STEP * np.cumsum(word[chunk])
        ramp = delay[chunk, None] + (delay[chunk + 1] - delay[chunk])[:, None] * offsets / beat
        positions = (chunk[:, None] * beat + offsets - 1 + 2 * ramp).ravel()
        out[:, 2 + first * beat : 2 + (first + chunk_beats) * beat] = interpolate(padded, positions)
        if not running.any():
            continue

        # Gardner error and eye contrast of every beat
        stream = out[:, first * beat : 2 + (first + chunk_beats) * beat]
        strobe = stream[:, 2::2]
        gardner = np.real(stream[:, 1:-1:2] * np.conj(strobe - stream[:, 0:-2:2]))
        contrast = np.abs(strobe) ** 2 - np.abs(stream[:, 3::2]) ** 2
        terms = np.stack([gardner, contrast]).sum(axis=1).reshape(2, chunk_beats, lanes).sum(axis=2) * running
        error = terms[0]

        # loop filter with the acquisition gains and the slip step
        acquiring = running & (chunk < build.los_beats + ACQUIRE_BEATS)
        proportional = error * ERROR_SCALE * 2.0 ** (acquiring - build.kp_shift)
        increment = error * ERROR_SCALE * 2.0 ** (2 * acquiring - build.ki_shift)
        error_filtered, eye_filtered = terms / beat @ weights + filtered[:, None] * powers
        filtered = np.array([error_filtered[-1], eye_filtered[-1]])
        now_negative = error_filtered < 0
        changed = now_negative != np.concatenate(([negative], now_negative[:-1]))
        slips = np.where(acquiring & (eye_filtered < 0) & changed, np.where(now_negative, 1.0, -1.0), 0.0)
        increment = increment + SLIP_STEP * np.concatenate(([pending_slip], slips[:-1]))
        negative, pending_slip = bool(now_negative[-1]), float(slips[-1])
        path = integrator + np.cumsum(increment)
        integrator = float(path[-1])
        word[chunk + build.ted_delay] = np.clip(proportional + path, -WORD_LIMIT, WORD_LIMIT)

    return out[:, 2:], delay


def half_band_seed(taps):
    """The adaptation's reseed: 181/256 at the centre and round(362/(πd))/256
    at odd distance d, alternating in sign, in the real parts of h_xx and
    h_yy."""
    centre = taps // 2
    seed = np.zeros((2, 2, taps), complex)
    for n in range(taps):
        d = abs(n - centre)
        if d == 0:
            value = 181
        elif d % 2:
            value = round(362 / (math.pi * d)) * (-1) ** ((d - 1) // 2)
        else:
            value = 0
        seed[0, 0, n] = seed[1, 1, n] = value / 256
    return seed


def shifted_seed(bank, step):
    """The half-band seed moved up by step, in turns per symbol, in every
    filter, scaled by the filter's centre tap over the seed's. Tap n reads
    sample 2k + c - n, so a passband at f needs the turn exp(j*pi*f*n)."""
    taps = bank.shape[2]
    centre = taps // 2
    seed = half_band_seed(taps)[0, 0]
    turn = np.exp(1j * math.pi * step * (np.arange(taps) - centre))
    return bank[:, :, centre, None] / seed[centre] * (seed * turn)


def oriented_seed(bank, orientation):
    """Both rows of the seed from its h_xx over the square root of two:
    h_xy = -h, h_yx = h for the real rotation and h_xy = h_yx = -jh for the
    complex one."""
    if orientation == 0:
        return bank
    h = bank[0, 0] / math.sqrt(2)
    cross = -h if orientation == 1 else -1j * h
    return np.array([[h, cross], [h if orientation == 1 else cross, h]])


def blind_error(modulation, mode, y):
    """CMA or RDE error y·(|y|² − R)."""
    power = np.abs(y) ** 2
    if mode == "rde" and modulation == mf.QAM16:
        middle = (RDE_RADII[:-1] + RDE_RADII[1:]) / 2
        radius = RDE_RADII[np.searchsorted(middle, power, side="right")]
    else:
        radius = CMA_RADIUS[modulation]
    return y * (power - radius)


def foe_terms(build, modulation, previous, y):
    """Fourth-power terms summed per beat over the used pairs of both
    polarizations. In the test build every symbol pairs with the one before,
    across beats too, and in the others the chain covers the first half of
    each beat. previous is the last symbol before y, or None at the start."""
    lanes = build.lanes
    if lanes == 4:
        chain = np.concatenate(((previous if previous is not None else np.zeros(2))[:, None], y), axis=1)
        later, earlier = chain[:, 1:], chain[:, :-1]
        valid = np.ones(y.shape, bool)
        if previous is None:
            valid[:, 0] = False
    else:
        beats = y.reshape(2, -1, lanes)[:, :, : lanes // 2 + 1]
        later, earlier = beats[:, :, 1:].reshape(2, -1), beats[:, :, :-1].reshape(2, -1)
        valid = np.ones(later.shape, bool)
    if modulation == mf.QAM16:
        for r in (later, earlier):
            power = np.abs(r) ** 2
            valid &= (power < mf.FOE_INNER_BELOW) | ((power >= mf.FOE_OUTER_FROM) & (power < mf.FOE_OUTER_BELOW))
    terms = np.where(valid, (later * np.conj(earlier)) ** 4, 0).sum(axis=0)
    return terms.reshape(-1, terms.size * lanes // y.shape[1]).sum(axis=1)


class CarrierRecovery:
    """Tentative pass and forgetting-factor estimate per polarization, run on
    consecutive spans of whole sub-blocks. A span needs the nine symbols
    of input after its end."""

    def __init__(self, modulation, alpha, window, symbols):
        self.modulation = modulation
        self.window = window
        self.weights = (alpha ** np.arange(1, window + 1))[::-1]
        self.terms = np.zeros((2, symbols), complex)
        self.theta = np.zeros(2)
        self.turns = np.zeros(2)
        self.started = np.zeros(2, bool)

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

        # an empty window holds the angle of the sub-block before, and the
        # first non-empty one of the record takes no step
        filled = sums != 0
        last = np.maximum.accumulate(np.where(filled, np.arange(sums.shape[1]), -1), axis=1)
        angles = np.where(last >= 0, np.take_along_axis(angles, np.maximum(last, 0), axis=1), self.theta[:, None])
        jumps = np.diff(np.concatenate((self.theta[:, None], angles), axis=1), axis=1)
        for pol in np.flatnonzero(~self.started & filled.any(axis=1)):
            jumps[pol, np.argmax(filled[pol])] = 0
        self.started |= filled.any(axis=1)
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


def back_end(build, modulation, x, alpha, window, keep=None):
    """Equalizer, adaptation, frequency offset and carrier recovery. A blind
    update of block j reaches block j + blind_delay, and a DD update, whose
    error the carrier recovery gives one block later, reaches block
    j + dd_delay, so that many blocks less one are equalized together.
    Returns the carrier recovery output z of every symbol that has one. A
    dict given as keep receives the equalizer output y, the derotated u and
    the NCO phase in turns."""
    plan = build.schedule(modulation)
    lanes, block_beats, taps = build.lanes, build.block_beats, build.taps
    blocks = x.shape[1] // 2 // BLOCK
    symbols = blocks * BLOCK
    padded = np.concatenate((np.zeros((2, taps)), x), axis=1)

    # tap n of symbol k reads sample 2k + c − n
    windows = np.lib.stride_tricks.sliding_window_view(padded, taps, axis=1)[:, build.centre_offset + 1 :: 2, ::-1]
    # the gradient takes the last grad_lanes lanes of every beat
    used_lanes = (np.arange(BLOCK) % lanes >= lanes - build.grad_lanes)[None, :, None]

    bank = half_band_seed(taps)
    # the block sums over the last four lanes of each beat and writes the seed
    # from the sums as they stood SEED_LAG beats before CMA
    first = build.los_beats
    last = min(plan["cma"] * block_beats - SEED_LAG, x.shape[1] // build.beat)
    timing = x[:, first * build.beat : last * build.beat].reshape(2, -1, build.beat)
    beats = timing[:, :, -2 * SEED_LANES :]
    if build.seed_shift:
        lag_one = (beats[:, :, 1:] * np.conj(beats[:, :, :-1])).sum()
        bank = shifted_seed(bank, np.angle(lag_one) / math.pi)
    orientation = build.seed_orientation
    if build.seed_choice:
        beats = timing[:, :, -2 * build.fourth_lanes :]
        rows = (beats[0], (beats[0] - beats[1]) / math.sqrt(2), (beats[0] - 1j * beats[1]) / math.sqrt(2))
        fourth = [np.sum(np.abs(row) ** 4) / max(np.sum(np.abs(row) ** 2), 1e-30) ** 2 for row in rows]
        orientation = (int(np.argmin(fourth)) + build.seed_orientation) % 3
    bank = oriented_seed(bank, orientation)
    changes = {}
    y = np.zeros((2, symbols), complex)
    u = np.zeros((2, symbols), complex)
    nco = np.zeros(symbols)
    z = np.zeros((2, symbols), complex)
    estimate = np.zeros(blocks * block_beats)
    recovery = CarrierRecovery(modulation, alpha, window, symbols)
    foe_filters = {}

    def mode_of(block):
        if block < plan["cma"]:
            return "frozen"
        if block >= plan["dd"]:
            return "dd"
        return "rde" if block >= plan["rde"] and modulation == mf.QAM16 else "cma"

    def gradient(error, block):
        rows = windows[:, block * BLOCK : (block + 1) * BLOCK]
        return np.einsum("ak,bkn->abn", error, np.conj(np.where(used_lanes, rows, 0)))

    average = 0j
    last_symbol = None
    step = 0.0
    phase = 0.0
    recovered = 0
    first_block = 0
    while first_block < blocks:
        blind = any(mode_of(block) in ("cma", "rde") for block in range(first_block, first_block + build.blind_delay + 1))
        group = min(build.blind_delay if blind else build.dd_delay - 1, blocks - first_block)
        group_beats = group * block_beats
        if group not in foe_filters:
            foe_filters[group] = leaky_matrix(build.foe_shift, group_beats)
        foe_weights, foe_powers = foe_filters[group]
        span = slice(first_block * BLOCK, (first_block + group) * BLOCK)
        samples = windows[:, span].reshape(2, group, BLOCK, taps)

        # equalizer, each block with the taps it would have
        banks = []
        for block in range(first_block, first_block + group):
            for change in changes.pop(block, []):
                bank = bank - change
            if build.reshape and block == plan["rde"]:
                bank = shifted_seed(bank, step)
            banks.append(bank)
        out = np.einsum("gabn,bgkn->agk", np.array(banks), samples)
        y[:, span] = out.reshape(2, -1)

        # CMA and RDE
        for index in range(group):
            block = first_block + index
            mode = mode_of(block)
            if mode in ("cma", "rde"):
                error = blind_error(modulation, mode, out[:, index])
                changes.setdefault(block + build.blind_delay, []).append(build.mu * gradient(error, block))

        # frequency-offset estimator and NCO
        out = y[:, span]
        sums = foe_terms(build, modulation, last_symbol, out)
        last_symbol = out[:, -1]
        averages = sums.real @ foe_weights + 1j * (sums.imag @ foe_weights) + average * foe_powers
        average = averages[-1]
        beats = first_block * block_beats + np.arange(group_beats)
        estimate[beats] = np.angle(averages) / (8 * math.pi)
        steps = np.where(beats >= plan["foe"] * block_beats, estimate[np.maximum(beats - build.foe_delay, 0)], step)
        step = float(steps[-1])
        starts = phase + lanes * np.concatenate(([0.0], np.cumsum(steps)[:-1]))
        phase = float(np.mod(starts[-1] + lanes * step, 1.0))
        nco[span] = (starts[:, None] + np.arange(lanes) * steps[:, None]).ravel()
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
            if mode_of(block + build.dd_arrival) == "dd":
                part = errors[:, block * BLOCK - recovered : (block + 1) * BLOCK - recovered]
                changes.setdefault(block + build.dd_delay, []).append(build.mu_dd * gradient(part, block))
        recovered = end

    if keep is not None:
        keep.update(y=y, u=u, nco=nco)
    return z[:, :recovered]


def run(build, modulation, rails, alpha, window, keep=None):
    """The whole chain. Returns z, the strobe delay in symbols per ADC beat and
    the schedule in blocks."""
    x, delay = timing(build, ingress(build, rails))
    return back_end(build, modulation, x, alpha, window, keep), delay, build.schedule(modulation)


def symbol_time(build, symbol, delay):
    """Transmitted-symbol time of output symbol k less the time of ADC sample 0:
    its centre tap is on sample 2k + c − (NTAPS − 1)/2, which the interpolator
    takes one sample behind the ADC sample of the same index, moved by the
    strobe delay."""
    beat = min(symbol // build.lanes, delay.size - 1)
    return (2 * symbol + build.centre_offset - build.taps // 2 - 1) / 2 + delay[beat]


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
    # the sign of a max-log LLR is the bit of the nearest point
    decided = mf.slice_words(modulation, z)
    payload = words >= 0
    difference = np.where(payload, decided ^ np.maximum(words, 0), 0)
    errors = sum(int(((difference >> b) & 1).sum()) for b in range(mf.bits_per_symbol(modulation)))
    return errors, int(payload.sum()) * mf.bits_per_symbol(modulation), lag
