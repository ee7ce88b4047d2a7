# Bit-true complex LLL
import numpy as np

from .fixed import rnd, sat, rsqrt_full, cmul, cmulc

WORK_W = 24
MU_W = 16
T_MIN = -128
T_MAX = 127


class _Overflow(Exception):
    pass


class Reducer:
    def __init__(self, state, job, cap):
        layers = state.layers
        self.layers = layers
        self.delta = job.delta
        self.cap = cap
        self.W = [[(int(state.R[j, k, 0]) << 4, int(state.R[j, k, 1]) << 4) for k in range(layers)]
                  for j in range(layers)]
        self.Q = [[(int(state.Qh[j, a, 0]) << 4, int(state.Qh[j, a, 1]) << 4) for a in range(8)]
                  for j in range(layers)]
        self.S = [(int(state.s[j, 0]) << 4, int(state.s[j, 1]) << 4) for j in range(layers)]
        self.T = [[(1 if j == k else 0, 0) for k in range(layers)] for j in range(layers)]
        self.Ti = [[(1 if j == k else 0, 0) for k in range(layers)] for j in range(layers)]
        self.rc = [tuple(state.rcp[j]) for j in range(layers)]
        self.swaps = 0
        self.capped = 0
        self.overflow = 0
        self.trace = []

    # size reduction of column k by column q
    def size_reduce(self, q, k):
        m, e = self.rc[q]
        w = self.W[q][k]
        mu = (sat(rnd(w[0] * m, 31 + e), MU_W), sat(rnd(w[1] * m, 31 + e), MU_W))
        if mu == (0, 0):
            return
        self.apply(q, k, mu, "SR")
        self.trace.append(("SR", q, k, mu))

    # one-half correction after a final size reduction step
    def correct(self, q, k):
        d = self.W[q][q][0]
        mu = tuple((1 if x > 0 else -1) if 2 * abs(x) > d else 0 for x in self.W[q][k])
        if mu == (0, 0):
            return
        self.apply(q, k, mu, "correction")
        self.trace.append(("correction", q, k, mu))

    # steps 3 and 4 of SR(q, k) with a given coefficient
    def apply(self, q, k, mu, step):
        layers = self.layers
        new_T = [None] * layers
        new_Ti = [None] * layers
        for j in range(layers):
            prod = cmul(mu, self.T[j][q])
            new_T[j] = (self.T[j][k][0] - prod[0], self.T[j][k][1] - prod[1])
            prod = cmul(mu, self.Ti[k][j])
            new_Ti[j] = (self.Ti[q][j][0] + prod[0], self.Ti[q][j][1] + prod[1])
        for value in new_T + new_Ti:
            if not (T_MIN <= value[0] <= T_MAX and T_MIN <= value[1] <= T_MAX):
                self.overflow = 1
                self.trace.append((step + " overflow", q, k, mu))
                raise _Overflow()
        for i in range(q + 1):
            prod = cmul(mu, self.W[i][q])
            self.W[i][k] = (sat(self.W[i][k][0] - prod[0], WORK_W), sat(self.W[i][k][1] - prod[1], WORK_W))
        for j in range(layers):
            self.T[j][k] = new_T[j]
            self.Ti[q][j] = new_Ti[j]

    def lovasz(self, p):
        a = self.W[p - 1][p]
        b = self.W[p - 1][p - 1][0]
        c = self.W[p][p][0]
        n2 = a[0] * a[0] + a[1] * a[1] + c * c
        return 100 * n2 < self.delta * b * b, a, b, c, n2

    def rotate(self, ga, gc, x, y):
        first = cmulc(ga, x)
        second = cmul(ga, y)
        top = (sat(rnd(first[0] + gc * y[0], 16), WORK_W), sat(rnd(first[1] + gc * y[1], 16), WORK_W))
        bottom = (sat(rnd(gc * x[0] - second[0], 16), WORK_W), sat(rnd(gc * x[1] - second[1], 16), WORK_W))
        return top, bottom

    def swap(self, p, a, b, c, n2):
        mb, eb = self.rc[p - 1]
        mc, ec = self.rc[p]
        m, k, xn = rsqrt_full(n2)
        n = rnd(xn * m, 29 - k)
        ga = (sat(rnd(a[0] * m, k - 1), 18), sat(rnd(a[1] * m, k - 1), 18))
        gc = sat(rnd(c * m, k - 1), 18)

        # exchange columns of W and T, rows of Ti
        for row in self.W:
            row[p - 1], row[p] = row[p], row[p - 1]
        for row in self.T:
            row[p - 1], row[p] = row[p], row[p - 1]
        self.Ti[p - 1], self.Ti[p] = self.Ti[p], self.Ti[p - 1]

        # rotate rows p-1 and p
        for j in range(self.layers):
            self.W[p - 1][j], self.W[p][j] = self.rotate(ga, gc, self.W[p - 1][j], self.W[p][j])
        self.W[p - 1][p - 1] = (n, 0)
        self.W[p][p - 1] = (0, 0)
        for a_index in range(8):
            self.Q[p - 1][a_index], self.Q[p][a_index] = self.rotate(
                ga, gc, self.Q[p - 1][a_index], self.Q[p][a_index])
        self.S[p - 1], self.S[p] = self.rotate(ga, gc, self.S[p - 1], self.S[p])

        # reciprocals of the new diagonal
        self.rc[p - 1] = (m, k - 16)
        u = rnd(mb * mc, 14)
        v = n * u
        t = v.bit_length() - 1
        self.rc[p] = (rnd(v, t - 14), 31 + eb + ec - t)
        self.swaps += 1
        self.trace.append(("swap", p))

    def run(self):
        layers = self.layers
        try:
            p = 1
            while p < layers:
                self.size_reduce(p - 1, p)
                fails, a, b, c, n2 = self.lovasz(p)
                if not fails:
                    p += 1
                elif self.swaps == self.cap:
                    self.capped = 1
                    break
                else:
                    self.swap(p, a, b, c, n2)
                    p = max(p - 1, 1)
            for k in range(1, layers):
                for q in range(k - 1, -1, -1):
                    self.size_reduce(q, k)
                    self.correct(q, k)
        except _Overflow:
            pass


def reduce_state(state, job, cap=None):
    layers = state.layers
    if layers < 2:
        return state
    reducer = Reducer(state, job, job.swap_cap if cap is None else cap)
    reducer.run()
    for j in range(layers):
        for k in range(layers):
            w = reducer.W[j][k]
            state.R_red[j, k] = (sat(rnd(w[0], 4), 18), sat(rnd(w[1], 4), 18))
            state.T[j, k] = reducer.T[j][k]
            state.T_inv[j, k] = reducer.Ti[j][k]
        for a in range(8):
            q = reducer.Q[j][a]
            state.Qh_red[j, a] = (sat(rnd(q[0], 4), 18), sat(rnd(q[1], 4), 18))
        state.s_red[j] = (sat(rnd(reducer.S[j][0], 4), 18), sat(rnd(reducer.S[j][1], 4), 18))
        state.rcp_red[j] = reducer.rc[j]
    state.swaps = reducer.swaps
    state.capped = reducer.capped
    state.overflow = reducer.overflow
    state.trace = reducer.trace
    state.W_work = reducer.W
    return state
