"""Floating-point model of the carrier phase recovery and its accuracy references.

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
RING_OUTER_ABOVE = 89950 / 65536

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


def tentative_phase(modulation, r):
    """Feed-forward reference: fourth power of the ring symbols over a centred
    16-symbol window per sub-block of four, unwrapped by quarter turns."""
    power = np.abs(r) ** 2
    ring = np.ones(r.size, bool)
    if modulation == QAM16:
        ring = (power < RING_INNER_BELOW) | (power > RING_OUTER_ABOVE)
    fourth = np.where(ring, r**4, 0)
    blocks = r.size // SUB_BLOCK
    cumulative = np.concatenate(([0], np.cumsum(fourth)))
    first = np.clip(np.arange(blocks) * SUB_BLOCK - WINDOW_BEFORE, 0, r.size)
    last = np.clip(np.arange(blocks) * SUB_BLOCK + WINDOW_AFTER + 1, 0, r.size)
    sums = cumulative[last] - cumulative[first]
    theta = np.angle(-sums) / 4
    step = np.diff(theta, prepend=theta[0])
    turns = np.cumsum(np.where(step < -math.pi / 4, 1, 0) - np.where(step > math.pi / 4, 1, 0))
    phase = theta + turns * math.pi / 2
    return np.repeat(phase, SUB_BLOCK)[: r.size]


def forgetting_sum(terms, alpha, window):
    """V(k) = sum over l = k-L .. k-1 of alpha^(k-l) t(l) (Eq. 2 without U)."""
    kernel = np.concatenate(([0.0], alpha ** np.arange(1, window + 1, dtype=float)))
    return np.convolve(terms, kernel)[: terms.size]


def carrier_recovery(modulation, r, alpha, window):
    """Two passes: tentative decisions from the feed-forward reference, then
    V(k) over them, the final decision and z(k) = r(k) V^*(k)/|V(k)|."""
    usable = r.size - r.size % SUB_BLOCK
    r = r[:usable]
    reference = np.exp(1j * tentative_phase(modulation, r))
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
