"""Floating-point model of the receiver chain and its accuracy references.

The phase-error expressions are Eq. 1 and Eq. 3 of *Study on the Performance
of Decision-Aided Maximum Likelihood Phase Estimation with a Forgetting
Factor* (section 2), extended by a decision delay of d symbols. With the
window ending d symbols before k the phase noise walks d more steps, which
adds d·σp² to either expression. The design has d = 0.
"""

import math

import numpy as np

QPSK = "qpsk"
QAM16 = "qam16"

# 16-QAM ring selection of the tentative pass, |r|^2 at unit mean power
RING_INNER_BELOW = 34340 / 65536
RING_OUTER_ABOVE = 98304 / 65536

# ring windows of the frequency-offset estimator at the register reset values,
# P = |r|^2 in units of 2^-12 from 0 to 2145 and from 5615 to 65535
FOE_INNER_BELOW = (2145 + 1) * 16 / 65536
FOE_OUTER_FROM = 5615 * 16 / 65536
FOE_OUTER_BELOW = (65535 + 1) * 16 / 65536

SUB_BLOCK = 4
WINDOW_BEFORE = 6
WINDOW_AFTER = 9


def eq1(window, phase_var, noise_var, delay=0):
    """Phase-error variance of the equal-weight DA ML estimator (alpha = 1)."""
    L = window
    return ((L + 1) * (2 * L + 1) / (6 * L) + delay) * phase_var + noise_var / (2 * L)


def eq3(alpha, window, phase_var, noise_var, delay=0):
    """Phase-error variance with forgetting factor alpha; Eq. 1 at alpha = 1."""
    if alpha == 1:
        return eq1(window, phase_var, noise_var, delay)
    a, L = alpha, window
    aL = a**L
    walk = ((1 - a ** (2 * L)) / (1 - a * a) + L * a ** (2 * L) - 2 * aL * (1 - aL) / (1 - a)) / (1 - aL) ** 2
    noise = 0.5 * (1 - a) * (1 + aL) / ((1 - aL) * (1 + a))
    return (walk + delay) * phase_var + noise * noise_var


def weighted_variance(alpha, window, phase_var, noise_var, delay=0):
    """The same variance summed directly over the window weights.

    Weight alpha^i on the estimate of symbol k - d - i, i = 1..L. The phase
    step into symbol k - j counts with the share of weight on symbols at or
    before k - j - 1.
    """
    weights = alpha ** np.arange(1, window + 1, dtype=float)
    weights /= weights.sum()
    tail = np.cumsum(weights[::-1])[::-1]
    walk = delay + float(np.sum(tail**2))
    return walk * phase_var + 0.5 * float(np.sum(weights**2)) * noise_var


def q_function(x):
    return 0.5 * math.erfc(x / math.sqrt(2.0))


def ber_awgn(modulation, snr_db):
    """Gray-coded bit error rate at symbol SNR Es/N0 in dB."""
    snr = 10.0 ** (snr_db / 10.0)
    if modulation == QPSK:
        return q_function(math.sqrt(snr))
    x = math.sqrt(snr / 5.0)
    return (3 * q_function(x) + 2 * q_function(3 * x) - q_function(5 * x)) / 4


def map_symbols(modulation, words):
    """Gray mapping of bit words, b0 in bit 0, unit mean power."""
    sign = lambda b: 1.0 - 2.0 * b
    if modulation == QPSK:
        return (sign(words & 1) + 1j * sign((words >> 1) & 1)) / math.sqrt(2.0)
    re = sign(words & 1) * (1 + 2 * ((words >> 1) & 1))
    im = sign((words >> 2) & 1) * (1 + 2 * ((words >> 3) & 1))
    return (re + 1j * im) / math.sqrt(10.0)


def slice_words(modulation, z):
    """Hard decisions as Gray bit words."""
    neg_i = (z.real < 0).astype(np.int64)
    neg_q = (z.imag < 0).astype(np.int64)
    if modulation == QPSK:
        return neg_i | (neg_q << 1)
    threshold = 2.0 / math.sqrt(10.0)
    outer_i = (np.abs(z.real) >= threshold).astype(np.int64)
    outer_q = (np.abs(z.imag) >= threshold).astype(np.int64)
    return neg_i | (outer_i << 1) | (neg_q << 2) | (outer_q << 3)


def bits_per_symbol(modulation):
    return 2 if modulation == QPSK else 4


def channel(modulation, count, snr_db, phase_var, seed, start_phase=None):
    """r(k) = m(k) exp(j theta(k)) + n(k) with a Wiener phase theta, from a
    random start phase unless one is given."""
    rng = np.random.default_rng(seed)
    words = rng.integers(0, 1 << bits_per_symbol(modulation), count)
    symbols = map_symbols(modulation, words)
    start = rng.uniform(-math.pi, math.pi) if start_phase is None else start_phase
    theta = start + np.cumsum(rng.normal(0.0, math.sqrt(phase_var), count))
    sigma = math.sqrt(10.0 ** (-snr_db / 10.0) / 2.0)
    noise = sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    return words, theta, symbols * np.exp(1j * theta) + noise


def tentative_phase(modulation, r, outer_above=RING_OUTER_ABOVE):
    """Feed-forward reference: fourth power of the ring symbols over a centred
    16-symbol window per sub-block of four, unwrapped by quarter turns."""
    power = np.abs(r) ** 2
    ring = np.ones(r.size, bool)
    if modulation == QAM16:
        ring = (power < RING_INNER_BELOW) | (power > outer_above)
    fourth = np.where(ring, r**4, 0)
    blocks = r.size // SUB_BLOCK
    cumulative = np.concatenate(([0], np.cumsum(fourth)))
    first = np.clip(np.arange(blocks) * SUB_BLOCK - WINDOW_BEFORE, 0, r.size)
    last = np.clip(np.arange(blocks) * SUB_BLOCK + WINDOW_AFTER + 1, 0, r.size)
    sums = cumulative[last] - cumulative[first]
    theta = np.mod(np.angle(-sums), 2 * math.pi) / 4

    # an empty window holds the angle of the sub-block before, 0 ahead of the
    # first non-empty one, whose step is 0
    empty = sums == 0
    last = np.maximum.accumulate(np.where(empty, -1, np.arange(blocks)))
    theta = np.where(last >= 0, theta[np.maximum(last, 0)], 0.0)
    step = np.diff(theta, prepend=theta[:1])
    if not empty.all():
        step[np.argmax(~empty)] = 0
    turns = np.cumsum(np.where(step < -math.pi / 4, 1, 0) - np.where(step > math.pi / 4, 1, 0))
    phase = theta + turns * math.pi / 2
    return np.repeat(phase, SUB_BLOCK)[: r.size]


def forgetting_sum(terms, alpha, window):
    """V(k) = sum over l = k-L .. k-1 of alpha^(k-l) t(l) (Eq. 2 without U)."""
    kernel = np.concatenate(([0.0], alpha ** np.arange(1, window + 1, dtype=float)))
    return np.convolve(terms, kernel)[: terms.size]


def carrier_recovery(modulation, r, alpha, window, outer_above=RING_OUTER_ABOVE):
    """Two passes: tentative decisions from the feed-forward reference, then
    V(k) over them, the final decision and z(k) = r(k) V^*(k)/|V(k)|."""
    usable = r.size - r.size % SUB_BLOCK
    r = r[:usable]
    reference = np.exp(1j * tentative_phase(modulation, r, outer_above))
    tentative = map_symbols(modulation, slice_words(modulation, r * np.conj(reference)))
    estimate = forgetting_sum(r * np.conj(tentative), alpha, window)
    phasor = np.exp(1j * np.angle(estimate))
    z = r * np.conj(phasor)
    return estimate, slice_words(modulation, z), z


def phase_error(estimate, theta):
    """Estimate minus true phase, folded into (-pi/4, pi/4]: the reference has
    a quarter-turn ambiguity that the pilots resolve in the design."""
    error = np.angle(estimate) - theta[: estimate.size]
    return np.mod(error + math.pi / 4, math.pi / 2) - math.pi / 4


def measured_std(alpha, window=10, phase_var=1e-3, snr_db=20.0, count=1_000_000, seed=1, modulation=QAM16):
    """Phase-error standard deviation of the float model, first window dropped."""
    _, theta, r = channel(modulation, count, snr_db, phase_var, seed)
    estimate, _, _ = carrier_recovery(modulation, r, alpha, window)
    error = phase_error(estimate, theta)[4 * window :]
    return float(np.std(error))


def bit_errors(modulation, words, decisions):
    """Bit errors between two word streams, after the best quarter-turn of the
    decisions (the frame preamble fixes it in the design)."""
    count = min(words.size, decisions.size)
    words, decisions = words[:count], decisions[:count]
    z = map_symbols(modulation, decisions)
    best = None
    for turn in range(4):
        rotated = slice_words(modulation, z * 1j**turn)
        difference = rotated ^ words
        errors = int(sum(((difference >> b) & 1).sum() for b in range(bits_per_symbol(modulation))))
        best = errors if best is None else min(best, errors)
    return best, count * bits_per_symbol(modulation)


# frame and slip units

SUPERFRAME = 4160
PREAMBLE = 64
PILOT_PERIOD = 32

# least preamble matches of a check pass, both polarizations
CHECK_THRESHOLD = 33


def align(z, reference, positions, expected):
    """Symbol offset and polarization order that match z to the preamble of
    the transmitted symbols, from the first superframes only. Every superframe
    has the same preamble, so the offset is taken within half a superframe of
    the expected one."""
    span = min(z.shape[1], 3 * SUPERFRAME)
    low = max(expected - SUPERFRAME // 2, 0)
    high = expected + SUPERFRAME // 2
    rows = slice(low, high + span)
    preamble = np.where(positions[:, rows] < PREAMBLE, reference[:, rows], 0)
    best = (0.0, 0, 0)
    for pol in range(2):
        for tx_pol in range(2):
            a = preamble[tx_pol]
            b = z[pol, :span]
            size = 1 << int(math.ceil(math.log2(a.size + b.size)))
            correlation = np.fft.ifft(np.fft.fft(a, size) * np.conj(np.fft.fft(b, size)))
            lag = low + int(np.argmax(np.abs(correlation[: high - low])))
            peak = abs(correlation[lag - low])
            if peak > best[0]:
                best = (peak, lag, pol ^ tx_pol)
    return best[1], best[2]


def quadrant_index(z):
    """Quadrant from the sign bits: 0 for (+, +), one more per turn by j."""
    neg_i = (z.real < 0).astype(int)
    neg_q = (z.imag < 0).astype(int)
    return 2 * neg_q + (neg_i ^ neg_q)


def correct_quadrants(z, reference, positions):
    """Quadrant Q per polarization as the frame and slip units set it. At each
    preamble the hypothesis with the most matches (the lowest on a tie) sets
    Q on both polarizations when both reach CHECK_THRESHOLD, and clears the
    pending pilot errors. Two consecutive pilots with the same non-zero
    quadrant error move Q from the second one on."""
    absolute = quadrant_index(z)
    sent = quadrant_index(reference)
    quadrant = [0, 0]
    pending = [0, 0]
    turns = np.zeros(z.shape, int)
    pilots = PREAMBLE + PILOT_PERIOD * np.arange((SUPERFRAME - PREAMBLE) // PILOT_PERIOD)
    for start in np.flatnonzero(positions[0] == 0):
        span = slice(start, start + PREAMBLE)
        if span.stop <= z.shape[1]:
            matches = [np.bincount((absolute[pol, span] - sent[pol, span]) % 4, minlength=4) for pol in range(2)]
            if all(count.max() >= CHECK_THRESHOLD for count in matches):
                for pol in range(2):
                    quadrant[pol] = int(np.argmax(matches[pol]))
                    pending[pol] = 0
                    turns[pol, start:] = quadrant[pol]
        for pilot in start + pilots[start + pilots < z.shape[1]]:
            for pol in range(2):
                error = int(absolute[pol, pilot] - sent[pol, pilot] - quadrant[pol]) % 4
                if error and error == pending[pol]:
                    quadrant[pol] = (quadrant[pol] + error) % 4
                    turns[pol, pilot:] = quadrant[pol]
                    pending[pol] = 0
                else:
                    pending[pol] = error
    return z * 1j ** (-turns)


def optimum_length(phase_var, noise_var):
    """Optimum memory length of the frequency-offset paper (section 2), rounded
    up and limited to 1 .. 32."""
    if phase_var <= 0:
        return 32
    value = 0.25 * math.sqrt(1 + 24 * noise_var / phase_var) - 0.75
    return min(32, max(1, math.ceil(value)))


def optimum_alpha(window, phase_var, noise_var):
    """Forgetting factor in 0.25 .. 1 that minimizes Eq. 3 at the given L."""
    grid = np.linspace(0.25, 1.0, 3001)
    values = [eq3(float(a), window, phase_var, noise_var) for a in grid]
    best = int(np.argmin(values))
    low = float(grid[max(best - 1, 0)])
    high = float(grid[min(best + 1, grid.size - 1)])
    golden = (math.sqrt(5) - 1) / 2
    for _ in range(60):
        left = high - golden * (high - low)
        right = low + golden * (high - low)
        if eq3(left, window, phase_var, noise_var) <= eq3(right, window, phase_var, noise_var):
            high = right
        else:
            low = left
    return (low + high) / 2


MONITOR_LAG = 257
PILOT_PERIOD = 32
SAMPLE_STAGE = 23
LOOK_BACK_SYMBOLS = 128


def quadrant(points):
    """Quadrant index of points, counted a quarter turn at a time from (+, +)."""
    index = np.where(points.real >= 0, np.where(points.imag >= 0, 0, 3), np.where(points.imag >= 0, 1, 2))
    return index.astype(np.int64)


def slip_reports(modulation, decisions, words):
    """Symbol indices at which the slip unit's rule confirms a slip, with every
    32nd symbol taken as a pilot: two consecutive pilots with the same
    non-zero quadrant error confirm it, and the quadrant moves by that error."""
    pilots = np.arange(0, decisions.size, PILOT_PERIOD)
    errors = (quadrant(map_symbols(modulation, decisions[pilots]))
              - quadrant(map_symbols(modulation, words[pilots]))) % 4
    reports = []
    turns = 0
    pending = 0
    for position, error in zip(pilots, errors):
        error = (int(error) - turns) % 4
        if error != 0 and error == pending:
            turns = (turns + error) % 4
            pending = 0
            reports.append(int(position))
        else:
            pending = error
    return reports


def excluded_beats(reports, beats, lanes):
    """Beats whose increments the monitor leaves out after each slip report,
    with a valid beat in every cycle: the look-back delay, which the report
    reaches with its own beat or, at the test build, four cycles after it, and
    the 256/lanes beats that enter after the report."""
    slip_delay = (lanes + 62) // lanes + 1 + 7 + 3
    offset = max(0, slip_delay - SAMPLE_STAGE)
    look_back = LOOK_BACK_SYMBOLS // lanes
    after = (MONITOR_LAG - 1) // lanes
    excluded = np.zeros(beats, bool)
    for symbol in reports:
        beat = symbol // lanes
        excluded[max(0, beat - look_back + 1):min(beats, beat + offset + after + 1)] = True
    return excluded


def monitor_estimates(modulation, r, words, alpha, window, lanes=4):
    """Phase statistics of the monitor on the carrier recovery output: lanes 0
    and 1 of every beat, a lag of one and of 257 symbols, and the radial error
    divided by |m|, so its variance is the same for every point. The
    increments of the beats around each slip that the pilots confirm are left
    out. Returns sigma_p^2, sigma_n^2, the drift in rad per symbol, the beats
    after the history fills and the increments kept."""
    estimate, decisions, z = carrier_recovery(modulation, r, alpha, window)
    points = map_symbols(modulation, decisions)
    phasor = np.exp(1j * np.angle(estimate))
    psi = np.angle(z * phasor * np.conj(points))
    radial = np.real(z * np.conj(points)) / np.abs(points) - np.abs(points)
    history = (MONITOR_LAG - 1) // lanes
    beats = np.arange(history, z.size // lanes)
    excluded = excluded_beats(slip_reports(modulation, decisions, words[: z.size]), z.size // lanes, lanes)
    kept = beats[~excluded[beats]]
    wrap = lambda x: np.mod(x + math.pi, 2 * math.pi) - math.pi
    lag_one = wrap(psi[kept * lanes + 1] - psi[kept * lanes])
    lag_long = wrap(psi[kept * lanes + 1] - psi[(kept - history) * lanes])
    phase_var = (np.var(lag_long) - np.var(lag_one)) / (MONITOR_LAG - 1)
    noise_var = 2 * np.var(radial[beats * lanes])
    drift = (np.mean(lag_long) - np.mean(lag_one)) / (MONITOR_LAG - 1)
    return float(phase_var), float(noise_var), float(drift), beats.size, kept.size
