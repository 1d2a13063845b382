"""Cycle model of the ingress and the timing error detector, from their chapters of the specification."""
import math

def rnd(v, s):
    return (v + (1 << (s - 1))) >> s

def clamp(v, lo, hi):
    return lo if v < lo else hi if v > hi else v

class Cfg:
    def __init__(self, vals):
        (self.int_delay, self.frac) = (vals[0:4], vals[4:8])
        (self.dc_leak, self.iq_step, self.agc_step, self.agc_target, self.los_thr,
         self.kp, self.ki, self.err_lim, self.drift_lim, self.window) = vals[8:18]
        (self.los_window, self.los_set, self.los_clear) = vals[18:21]

LATENCY = 14
HISTORY = 19
# timing loop acquisition: beats with the wide gains, their extra shifts, and the slip step
ACQUIRE_BEATS = 1024
PROP_BOOST = 1
INC_BOOST = 2
KICK = 1 << 23
# hang-up pulse near the eye edge: beats in a row that start it, and its size on the word
HANG_BEATS = 16
PULSE = 1 << 22
# a loop setting presented in cycle t acts from the edge that ends cycle t + 4
SETTING_CLOCKS = 4
# agc acquisition: updates after a reset or a frozen beat, and the largest step shift meanwhile
AGC_ACQUIRE_UPDATES = 1024
AGC_ACQUIRE_SHIFT = 6
# the correlation and balance loops likewise, for their own count of C and G updates, with one
# more shift each time the count doubles from IQ_FIRST_STAGE updates on
IQ_ACQUIRE_UPDATES = 2048
IQ_ACQUIRE_SHIFT = 4
IQ_FIRST_STAGE = 256


def iq_acquire_shift(updates):
    """largest i/q step shift after the given count of updates, None once acquired"""
    if updates >= IQ_ACQUIRE_UPDATES:
        return None
    shift = IQ_ACQUIRE_SHIFT
    while updates >= IQ_FIRST_STAGE << (shift - IQ_ACQUIRE_SHIFT):
        shift += 1
    return shift

class Ingress:
    def __init__(self, lanes, cfg):
        self.L = lanes; self.S = 2 * lanes; self.n = int(math.log2(self.S)); self.cfg = cfg
        self.presented = [cfg] * SETTING_CLOCKS   # settings of the last clocks, oldest first
        self.agc_before = [0, 0]  # agc update count two clocks and one clock back
        self.iq_before = [0, 0, 0]  # i/q update count three, two and one clocks back
        self.reset()
        self.out = {}       # cycle -> (valid, restart, stop, tag, samples[2][S] of (re, im))
        self.status = {}    # cycle -> (los, px, py)
        self.status_state = (1, 0, 0)

    def reset(self):
        self.accepted_prev = 0; self.tag = 0
        self.hist = [[0] * HISTORY for _ in range(4)]
        self.M = [0] * 4
        self.Cacc = [0, 0]; self.Gacc = [1 << 30] * 2; self.Aacc = [1 << 27] * 2
        self.agc_updates = 0
        self.iq_updates = 0
        self.beats = {}     # accept cycle -> dict
        self.dc_updates = {}    # edge -> list of (rail, u, accept cycle)
        self.loop_updates = {}  # edge -> list of (pol, C, B, P, a, accept cycle)
        self.los_events = {}    # edge -> (px, py, accept cycle)
        self.weak = {}          # accept cycle -> below the loss-of-signal threshold
        self.decisions = {}     # edge -> beat power P of the cycle decided there
        self.win_sum = 0; self.win_beats = 0; self.low = 0; self.good = 0
        self.acc_hist = {}

    def deskew(self, r, rail, restart):
        hist = [0] * HISTORY if restart else self.hist[r]
        ext = hist + list(rail)
        self.hist[r] = ext[-HISTORY:]
        D = min(self.cfg.int_delay[r], 16); m = self.cfg.frac[r]
        m6 = rnd(2731 * m, 5)
        y = []
        for j in range(self.S):
            e = HISTORY + j
            x0, x1, x2, x3 = ext[e - D], ext[e - D - 1], ext[e - D - 2], ext[e - D - 3]
            V3 = -x0 + 3 * x1 - 3 * x2 + x3
            V2 = 3 * x0 - 6 * x1 + 3 * x2
            V1 = -2 * x0 - 3 * x1 + 6 * x2 - x3
            t3 = 16 * V3
            t2 = 16 * V2 + rnd(m * t3, 8)
            t1 = 16 * V1 + rnd(m * t2, 8)
            yy = 16 * x1 + rnd(m6 * t1, 17)
            assert -32768 <= t2 < 32768 and -32768 <= t1 < 32768 and -4096 <= yy < 4096
            y.append(yy)
        return y

    def step(self, t, srst, valid, cmd, rails):
        """cmd = (dc_freeze, iq_freeze, agc_freeze, restart); rails = 4 lists of S ints"""
        n, S = self.n, self.S
        # reads in cycle t: dc subtraction of the beat accepted at t-9
        b = self.beats.get(t - 9)
        if b is not None:
            b['d'] = [[yy - rnd(self.M[r], 16) for yy in b['y'][r]] for r in range(4)]
        # loop registers as seen in cycle t, kept for the read of c one clock later
        self.acc_hist[t] = (list(self.Cacc), list(self.Gacc), list(self.Aacc))
        self.acc_hist.pop(t - 3, None)
        # gram-schmidt and agc of the beat accepted at t-10: c from cycle t-1, a and g from t
        b = self.beats.get(t - 10)
        if b is not None:
            samples = []
            for p in range(2):
                c1 = self.acc_hist[t - 1][0]; g2 = self.acc_hist[t][1]; a2 = self.acc_hist[t][2]
                c = c1[p] >> 16; g = g2[p] >> 16; a = a2[p] >> 17
                q = min(rnd(a * g, 14), 32767)
                I = b['d'][2 * p]; Q = b['d'][2 * p + 1]
                lane = []
                for j in range(S):
                    qp = Q[j] - rnd(c * I[j], 14)
                    io = clamp(rnd(a * I[j], 14), -512, 511)
                    qo = clamp(rnd(q * qp, 14), -512, 511)
                    lane.append((io, qo))
                samples.append(lane)
                Cs = sum(qo if io >= 0 else -qo for io, qo in lane)
                Bs = sum(abs(io) - abs(qo) for io, qo in lane)
                Ps = sum(io * io + qo * qo for io, qo in lane)
                self.loop_updates.setdefault(t - 10 + 19 + n, []).append((p, Cs, Bs, Ps, a, t - 10))
            self.out[t - 10 + LATENCY] = (1, b['restart'], 0, b['tag'], samples)
            del self.beats[t - 10]
        # updates at the edge ending t, with the settings presented in cycle t - 4, the agc
        # step capped by its update count of cycle t - 2 and the i/q step by its count of t - 3
        loop = self.presented[0]
        agc_acquiring = self.agc_before[0] < AGC_ACQUIRE_UPDATES
        iq_cap = iq_acquire_shift(self.iq_before[0])
        agc_updates_now = self.agc_updates
        iq_updates_now = self.iq_updates
        if not srst:
            los = self.status_state[0]
            ev = self.los_events.pop(t, None)
            if ev is not None:
                px, py, c = ev
                self.weak[c] = 1 if px + py < 2 * loop.los_thr else 0
                self.status_state = (los, px, py)
            # window decision of the cycle accepted 5 + n clocks ago, a gap when none was
            P = self.decisions.pop(t, None)
            if P is None:
                los = 1
                self.win_sum = self.win_beats = self.low = self.good = 0
            elif self.win_beats + 1 < (1 << loop.los_window):
                self.win_sum += P; self.win_beats += 1
            else:
                low = self.win_sum + P < loop.los_thr << (loop.los_window + 1)
                self.win_sum = self.win_beats = 0
                if low:
                    if self.low + 1 >= loop.los_set:
                        los = 1
                    self.good = 0; self.low = min(self.low + 1, 15)
                else:
                    if self.good + 1 >= loop.los_clear:
                        los = 0
                    self.low = 0; self.good = min(self.good + 1, 15)
            self.status_state = (los,) + self.status_state[1:]
            for r, u, c in self.dc_updates.pop(t, []):
                if not cmd[0] and not self.weak[c]:
                    k = loop.dc_leak
                    self.M[r] = self.M[r] - (self.M[r] >> k) + (u >> k)
            updated = False
            for p, Cs, Bs, Ps, a, c in self.loop_updates.pop(t, []):
                weak = self.weak[c] if p == 0 else self.weak.pop(c)
                if weak:
                    continue
                updated = True
                if not cmd[1]:
                    s = loop.iq_step if iq_cap is None else min(loop.iq_step, iq_cap)
                    self.Cacc[p] = clamp(self.Cacc[p] + ((Cs << (21 - n)) >> s), -(1 << 31), (1 << 31) - 1)
                    self.Gacc[p] = clamp(self.Gacc[p] + ((Bs << (21 - n)) >> s), 0, (1 << 32) - 1)
                if not cmd[2]:
                    T = loop.agc_target
                    e = -T if (Ps >> n) > 2 * T else T - (Ps >> n)
                    s = min(loop.agc_step, AGC_ACQUIRE_SHIFT) if agc_acquiring else loop.agc_step
                    self.Aacc[p] = clamp(self.Aacc[p] + ((2 * a * e) >> s), 1 << 17, (1 << 32) - 1)
            if updated:
                self.agc_updates = 0 if cmd[2] else min(self.agc_updates + 1, AGC_ACQUIRE_UPDATES)
                self.iq_updates = 0 if cmd[1] else min(self.iq_updates + 1, IQ_ACQUIRE_UPDATES)
            # a restart puts the means and loop registers back to their reset values
            if cmd[3]:
                self.M = [0] * 4
                self.Cacc = [0, 0]; self.Gacc = [1 << 30] * 2; self.Aacc = [1 << 27] * 2
                self.agc_updates = 0
                self.iq_updates = 0
        accept = valid and not srst
        if srst:
            out_keep = {k: v for k, v in self.out.items() if k <= t}
            status_state = (1, 0, 0)
            self.reset()
            self.out = out_keep
            self.status_state = status_state
        self.status[t + 1] = self.status_state
        if accept:
            restart = 0 if self.accepted_prev else 1
            y = [self.deskew(r, rails[r], restart) for r in range(4)]
            px = sum(rails[0][j] ** 2 + rails[1][j] ** 2 for j in range(S)) >> n
            py = sum(rails[2][j] ** 2 + rails[3][j] ** 2 for j in range(S)) >> n
            self.beats[t] = {'y': y, 'restart': restart, 'tag': self.tag}
            for r in range(4):
                u = sum(y[r]) << (16 - n)
                self.dc_updates.setdefault(t + 9 + n, []).append((r, u, t))
            self.los_events[t + 3 + n] = (px, py, t)
            self.decisions[t + 5 + n] = px + py
            self.tag = (self.tag + self.L) & 0xffffffff
        elif self.accepted_prev and not srst:
            self.out[t + LATENCY] = (0, 0, 1, 0, None)
        self.accepted_prev = 1 if accept else 0
        self.presented = self.presented[1:] + [self.cfg]
        self.agc_before = [self.agc_before[1], agc_updates_now]
        self.iq_before = self.iq_before[1:] + [iq_updates_now]


class Ted:
    def __init__(self, lanes, cfg):
        self.L = lanes; self.S = 2 * lanes; self.n = int(math.log2(self.S)); self.cfg = cfg
        self.hist = [[(0, 0), (0, 0)] for _ in range(2)]
        self.errors = {}   # edge of p1 -> (e, restart)
        self.reset_state()
        self.word = {}; self.locked = {}

    def reset_state(self):
        self.R = 0; self.F = 0; self.C = 0; self.w = 0
        self.count = 0; self.start = 0
        self.acquire_count = 0; self.negative = 0; self.kick = 0; self.opening = 1
        self.known = 0; self.hang_count = 0; self.pulse_count = 0; self.pulse_down = 0; self.hold = 0
        self.p1 = None; self.p2 = None; self.p3 = None; self.tok4 = None; self.res5 = None
        self.lock = 0

    def step(self, t, srst, enable, out):
        n = self.n
        # pipeline registers visible during t: p1 (prop, inc, en, restart), p2 (prop), p3 (over, R, restart)
        new = {}
        # input beat on the TED input in cycle t: error reaches p1 at edge t+3+n
        if out is not None and out[0]:
            restart = out[1]; samples = out[4]
            e = 0
            c = 0
            for p in range(2):
                ext = ([(0, 0), (0, 0)] if restart else self.hist[p]) + samples[p]
                self.hist[p] = samples[p][-2:]
                for j in range(self.L):
                    mid = ext[2 * j + 1]; a = ext[2 * j + 2]; b = ext[2 * j]
                    e += mid[0] * (a[0] - b[0]) + mid[1] * (a[1] - b[1])
                    strobe = samples[p][2 * j]; after = samples[p][2 * j + 1]
                    c += strobe[0] ** 2 - after[0] ** 2 + strobe[1] ** 2 - after[1] ** 2
            self.errors[t + 3 + n] = (e, c, restart)
        # edge ending t
        ev = self.errors.pop(t, None)
        new_p1 = None
        acquiring = not self.lock and self.acquire_count != ACQUIRE_BEATS
        acquire_count = self.acquire_count
        if ev is not None:
            e, c, restart = ev
            boost = 1 if acquiring else 0
            prop = clamp((e << (8 + PROP_BOOST * boost)) >> self.cfg.kp, -(1 << 25), 1 << 25)
            inc = clamp((e << (16 + INC_BOOST * boost)) >> self.cfg.ki, -(1 << 32), 1 << 32)
            new_p1 = (prop, inc, e >> n, c >> n, restart)
            if restart:
                acquire_count = 1
            elif acquire_count != ACQUIRE_BEATS:
                acquire_count += 1
        new_p2 = None; new_p3 = None; new_tok4 = None; new_res5 = None
        R, F, C, w = self.R, self.F, self.C, self.w
        count, start, lock = self.count, self.start, self.lock
        negative, kick, opening = self.negative, self.kick, self.opening
        known, hang_count, hold = self.known, self.hang_count, self.hold
        pulse_count, pulse_down = self.pulse_count, self.pulse_down
        lim = self.cfg.err_lim << (11 - n)
        hold_next = 0
        if self.p1 is not None:
            prop, inc, en, cn, restart = self.p1
            base = 0 if restart else self.R
            step = 0 if restart else self.kick * KICK
            R = clamp(base + inc + step, -(1 << 31), (1 << 31) - 1)
            fb = 0 if restart else self.F
            F = fb - (fb >> (11 - n)) + en
            cb = 0 if restart else self.C
            C = cb - (cb >> (11 - n)) + cn
            new_p2 = (prop, restart)
        # a sign change of F while C is negative is a slip, which steps the integrator at its next update;
        # strobes held near the eye edge get a pulse on the word, and lock and slips wait for C > 0
        pulse = 0
        if self.p2 is not None:
            restart = self.p2[1]
            near_edge = self.C <= -(lim >> 2) and self.C + self.F < 0 and self.C - self.F < 0
            hang_beat = acquiring and not self.hold and near_edge
            pulse_start = not restart and hang_beat and self.hang_count == HANG_BEATS - 1
            hold_next = 1 if not restart and (pulse_start or (self.hold and not (self.pulse_count == 0 and self.C > 0))) else 0
            if not restart and self.pulse_count:
                pulse = -PULSE if self.pulse_down else PULSE
            slip = not restart and acquiring and self.known and not self.hold and not pulse_start and self.C < 0
            kick = 0
            if slip and not self.negative and self.F < 0:
                kick = 1
            elif slip and self.negative and self.F >= 0:
                kick = -1
            negative = 1 if self.F < 0 else 0
            known = 1
            hold = hold_next
            hang_count = 0 if restart or not hang_beat or pulse_start else self.hang_count + 1
            if restart:
                pulse_count = 0
            elif pulse_start:
                pulse_count = 1 << (10 - n); pulse_down = 1 if self.F < 0 else 0
            elif self.pulse_count:
                pulse_count = self.pulse_count - 1
        elif self.p1 is not None:
            kick = 0
        if self.p2 is not None:
            prop, restart = self.p2
            w = clamp(prop + (self.R >> 8) + pulse, -(1 << 23), (1 << 23) - 1)
            over = 1 if (self.F >= lim or self.F <= -lim or self.C <= -(lim >> 2) or hold_next) else 0
            new_p3 = (over, self.R, restart)
        if self.p3 is not None:
            over, Rb, restart = self.p3
            first = restart or self.count == 0
            beats = 1 if first else self.count + 1
            W = max(self.cfg.window, 1)
            sv = 0 if restart else self.start
            drift = Rb - sv
            dl = self.cfg.drift_lim << 12
            # a beat out of limits, or with the integrator moved by the drift limit, ends its window as a failed one
            bad = 1 if (over or drift >= dl or drift <= -dl) else 0
            # the window that opens at the enable or a restart never sets lock
            first_window = 1 if restart else self.opening
            if bad or beats >= W:
                new_tok4 = (restart, 1, bad, first_window); count, start, opening = 0, Rb, 0
            else:
                new_tok4 = (restart, 0, bad, first_window); count, start, opening = beats, sv, first_window
        if self.tok4 is not None:
            new_res5 = self.tok4
        if self.res5 is not None:
            restart, end, bv, first_window = self.res5
            if end:
                lock = 0 if bv or first_window else 1
            elif restart:
                lock = 0
        # registers without enable clear: p1 and the stage carries
        self.p1 = new_p1; self.p2 = new_p2; self.p3 = new_p3
        if srst:
            self.reset_state(); self.p1 = self.p2 = self.p3 = None; self.errors = {}
        elif not enable:
            self.R = self.F = self.C = self.w = 0; self.count = self.start = 0
            self.tok4 = self.res5 = None; self.lock = 0
            self.acquire_count = self.negative = self.kick = 0; self.opening = 1
            self.known = self.hang_count = self.pulse_count = self.pulse_down = self.hold = 0
        else:
            self.R, self.F, self.C, self.w = R, F, C, w
            self.count, self.start, self.lock = count, start, lock
            self.acquire_count, self.negative, self.kick = acquire_count, negative, kick
            self.opening = opening
            self.known, self.hang_count, self.hold = known, hang_count, hold
            self.pulse_count, self.pulse_down = pulse_count, pulse_down
            self.tok4 = new_tok4; self.res5 = new_res5
        self.word[t + 1] = self.w; self.locked[t + 1] = self.lock
