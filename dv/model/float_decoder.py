import numpy as np

MSG_MAX = 127
LLR_MAX = 31
KNOWN_ZERO = 1e30


class Schedule:
    """Edge geometry of one fresh chain of n steps, checks 0..n-1.

    Edge e of check s: 0 D0 v(s), 1 DM v(s-M), 2 DA v(s-a), 3..5 U1..U3
    u(s-b). Edges to bits before the chain start are masked. The message
    from a check beyond the last step is 0, because such checks never run.
    """

    def __init__(self, code, n):
        self.n = n
        time = np.arange(n)
        phase = time % code.t
        delay = np.array(code.delay)
        fwd = np.array(code.fwd)
        back = np.stack(
            [np.zeros(n, int), np.full(n, code.m), delay[phase, 0], delay[phase, 1], delay[phase, 2], delay[phase, 3]]
        )
        self.bit = time[None] - back
        self.masked = self.bit < 0
        self.bit[self.masked] = 0

        ahead = np.stack([np.zeros(n, int), np.full(n, code.m), fwd[phase, 0], fwd[phase, 1], fwd[phase, 2], fwd[phase, 3]])
        self.check = time[None] + ahead
        self.reached = self.check < n
        self.check[~self.reached] = 0


def min_sum(inputs, offset):
    """Offset min-sum over axis 0: sign of the other inputs times max(min of the others - offset, 0)."""
    magnitude = np.abs(inputs)
    negative = inputs < 0
    parity = np.logical_xor.reduce(negative, axis=0)
    first = np.argmin(magnitude, axis=0)
    min1 = np.take_along_axis(magnitude, first[None], axis=0)[0]
    np.put_along_axis(magnitude, first[None], np.inf, axis=0)
    min2 = magnitude.min(axis=0)
    edge = np.arange(inputs.shape[0]).reshape((-1,) + (1,) * (inputs.ndim - 1))
    out = np.maximum(np.where(edge == first[None], min2[None], min1[None]) - offset, 0)
    return np.where(parity[None] ^ negative, -out, out)


def decode(code, llr_u, llr_v, iterations, offset, fixed=False, schedule=None):
    """Offset min-sum with one flooding iteration per active processor.

    llr_u and llr_v are (n, lanes) channel LLRs of a fresh terminated chain,
    tail included, positive meaning 0. With fixed=True the inputs must be
    integers and messages saturate to 8 bits as in the decoder; otherwise
    everything is float and masked inputs count as certain zeros.
    Returns hard decisions (hard_u, hard_v).
    """
    llr_u = np.asarray(llr_u)
    n = llr_u.shape[0]
    schedule = schedule or Schedule(code, n)
    dtype = np.int32 if fixed else np.float32
    lam = [np.asarray(llr_v, dtype), np.asarray(llr_u, dtype)]
    known = MSG_MAX if fixed else KNOWN_ZERO
    message = [lam[0], lam[0], lam[0], lam[1], lam[1], lam[1]]
    hard_u = (lam[1] < 0).astype(np.uint8)
    hard_v = (lam[0] < 0).astype(np.uint8)

    for _ in range(iterations):
        inputs = np.stack([message[e][schedule.bit[e]] for e in range(6)]).astype(np.float32)
        inputs[schedule.masked] = known
        c2v = min_sum(inputs, offset).astype(dtype)

        gathered = []
        for e in range(6):
            value = c2v[e][schedule.check[e]]
            value[~schedule.reached[e]] = 0
            gathered.append(value)
        total_v = gathered[0] + gathered[1] + gathered[2]
        total_u = gathered[3] + gathered[4] + gathered[5]
        hard_v = (lam[0] + total_v < 0).astype(np.uint8)
        hard_u = (lam[1] + total_u < 0).astype(np.uint8)

        message = []
        for e in range(6):
            own = lam[0] if e < 3 else lam[1]
            total = total_v if e < 3 else total_u
            value = own + total - gathered[e]
            if fixed:
                value = np.clip(value, -MSG_MAX, MSG_MAX)
            message.append(value)
    return hard_u, hard_v


def quantize(x, sigma, scale):
    """Channel LLR of BPSK samples as the testbench modem makes it."""
    return np.clip(np.rint(x * 2.0 / sigma**2 * scale), -LLR_MAX, LLR_MAX).astype(np.int32)
