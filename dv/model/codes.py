import json
import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

RATES = ("1/2", "2/3", "3/4", "4/5")
PUNCT_PERIOD = (1, 2, 3, 4)
EDGE_CLASSES = ("DA", "U1", "U2", "U3")
BANKMAP_FIELDS = ("bank", "base", "log2_w", "q")
N_PRE_BANKS = 12

# Slot word layout
W_PARAM = 0x000
W_PUNCT = 0x001
W_DELAY = 0x100
W_FWD = 0x101
W_TAIL = 0x102
W_TMASK = 0x400
W_BANKMAP = 0x800


class CodeError(ValueError):
    pass


def t_max_for(m_max):
    return min(64, m_max // 2)


def tmask_words(m_max):
    return max(1, m_max // 32)


# CODE CONTAINER


@dataclass
class Code:
    name: str
    m_max: int
    m: int
    t: int
    delay: list  # per phase [a, b1, b2, b3]
    fwd: list = field(default_factory=list)  # per bit phase [fa, fb1, fb2, fb3]
    tail: list = field(default_factory=list)
    tmask: list = field(default_factory=list)  # per phase, int with bit j = mask bit j
    punct: list = field(default_factory=lambda: [1, 1, 1, 1])
    bankmap: list = field(default_factory=list)  # per phase, 8 x [bank, base, log2_w, q]
    n_pre_banks: int = N_PRE_BANKS
    valid: bool = True
    note: str = ""
    seed: int = 0
    generated_by: str = ""

    @property
    def t_max(self):
        return t_max_for(self.m_max)

    def to_json(self):
        return {
            "generated_by": self.generated_by,
            "name": self.name,
            "valid": self.valid,
            "note": self.note,
            "seed": self.seed,
            "m_max": self.m_max,
            "t_max": self.t_max,
            "n_pre_banks": self.n_pre_banks,
            "M": self.m,
            "T": self.t,
            "delay_fields": ["a", "b1", "b2", "b3"],
            "delay": self.delay,
            "fwd_fields": ["fa", "fb1", "fb2", "fb3"],
            "fwd": self.fwd,
            "tail": self.tail,
            "tmask": ["0x%0*x" % (self.m_max // 4, mask) for mask in self.tmask],
            "punct_rates": list(RATES),
            "punct": self.punct,
            "bankmap_fields": list(BANKMAP_FIELDS),
            "bankmap": self.bankmap,
        }

    @classmethod
    def from_json(cls, data):
        return cls(
            name=data["name"],
            m_max=data["m_max"],
            m=data["M"],
            t=data["T"],
            delay=[list(row) for row in data["delay"]],
            fwd=[list(row) for row in data["fwd"]],
            tail=list(data["tail"]),
            tmask=[int(mask, 16) for mask in data["tmask"]],
            punct=list(data["punct"]),
            bankmap=[[list(entry) for entry in row] for row in data["bankmap"]],
            n_pre_banks=data.get("n_pre_banks", N_PRE_BANKS),
            valid=data.get("valid", True),
            note=data.get("note", ""),
            seed=data.get("seed", 0),
            generated_by=data.get("generated_by", ""),
        )


def load_code(path):
    path = Path(path)
    if path.is_dir():
        path = path / "code.json"
    return Code.from_json(json.loads(path.read_text()))


# DELAYS AND FORWARD OFFSETS


def forward_offsets(delay, t):
    fwd = [[0] * 4 for _ in range(t)]
    seen = [[False] * t for _ in range(4)]
    for phase in range(t):
        for term in range(4):
            d = delay[phase][term]
            bit_phase = (phase - d) % t
            if seen[term][bit_phase]:
                raise CodeError("term %d is not a permutation of the phases" % term)
            seen[term][bit_phase] = True
            fwd[bit_phase][term] = d
    return fwd


def code_rule_errors(m, t, delay, m_max):
    errors = []
    if not 4 <= m <= m_max:
        errors.append("M=%d outside 4..%d" % (m, m_max))
    if not 2 <= t <= t_max_for(m_max):
        errors.append("T=%d outside 2..%d" % (t, t_max_for(m_max)))
    if len(delay) != t:
        errors.append("delay table has %d phases" % len(delay))
        return errors
    for phase, (a, b1, b2, b3) in enumerate(delay):
        for d in (a, b1, b2, b3):
            if not 1 <= d <= m - 1:
                errors.append("phase %d delay %d outside 1..M-1" % (phase, d))
            if d % t == 0:
                errors.append("phase %d delay %d is a multiple of T" % (phase, d))
        if len({b1, b2, b3}) != 3:
            errors.append("phase %d b delays not distinct" % phase)
    for term in range(4):
        targets = {(phase - delay[phase][term]) % t for phase in range(t)}
        if len(targets) != t:
            errors.append("term %d is not a permutation" % term)
    return errors


def _random_matching(rng, t, allowed):
    # allowed[phase] lists the bit phases the term may reach from check phase
    match_bit = [-1] * t

    def augment(phase, visited):
        candidates = list(allowed[phase])
        rng.shuffle(candidates)
        for bit_phase in candidates:
            if visited[bit_phase]:
                continue
            visited[bit_phase] = True
            if match_bit[bit_phase] < 0 or augment(match_bit[bit_phase], visited):
                match_bit[bit_phase] = phase
                return True
        return False

    order = list(range(t))
    rng.shuffle(order)
    for phase in order:
        if not augment(phase, [False] * t):
            raise CodeError("no permutation for this M and T")
    result = [0] * t
    for bit_phase, phase in enumerate(match_bit):
        result[phase] = bit_phase
    return result


def draw_delays(rng, m, t, low=1, attempts=200):
    """Draw a, b1, b2, b3 per phase; low raises the smallest delay allowed."""
    by_residue = {}
    for d in range(max(1, low), m):
        if d % t:
            by_residue.setdefault(d % t, []).append(d)
    for _ in range(attempts):
        delay = [[0] * 4 for _ in range(t)]
        try:
            for term in range(4):
                taken = [set(row[1:term]) if term > 1 else set() for row in delay]
                allowed = [
                    [(phase - r) % t for r, values in by_residue.items() if set(values) - taken[phase]]
                    for phase in range(t)
                ]
                bit_phase = _random_matching(rng, t, allowed)
                for phase in range(t):
                    choices = sorted(set(by_residue[(phase - bit_phase[phase]) % t]) - taken[phase])
                    delay[phase][term] = int(choices[rng.integers(len(choices))])
        except CodeError:
            continue
        return delay
    raise CodeError("no delays for M=%d T=%d" % (m, t))


# GF(2) HELPERS


def gf2_solve(matrix, rhs):
    """Solve matrix @ x = rhs over GF(2) for square invertible matrix."""
    size = matrix.shape[0]
    work = np.concatenate([matrix.astype(np.uint8) & 1, rhs.reshape(size, -1).astype(np.uint8) & 1], axis=1)
    for col in range(size):
        pivots = np.nonzero(work[col:, col])[0]
        if pivots.size == 0:
            raise CodeError("singular matrix")
        pivot = col + pivots[0]
        if pivot != col:
            work[[col, pivot]] = work[[pivot, col]]
        rows = np.nonzero(work[:, col])[0]
        rows = rows[rows != col]
        work[rows] ^= work[col]
    return work[:, size:]


def apply_a(state, fa, m):
    """Left-multiply by the zero-input encoder step A (rows are live state bits)."""
    out = np.empty_like(state)
    out[:-1] = state[1:]
    out[m - 1] = state[0]
    out[fa - 1] ^= state[0]
    return out


def row_times_a(row, fa, m):
    out = np.empty_like(row)
    out[1:] = row[:-1]
    out[0] = row[m - 1] ^ row[fa - 1]
    return out


def input_vector(fwd_row, m):
    b = np.zeros(m, dtype=np.uint8)
    for offset in fwd_row[1:]:
        b[offset - 1] ^= 1
    return b


# TERMINATION


def termination(m, t, fwd):
    """Deadbeat periodic feedback for the tail.

    The live encoder state is x = f[0..M-1]. A step at phase phi is
    x' = A_phi x + b_phi u, where A_phi shifts x and feeds v = x[0] back at
    M-1 and fa(phi)-1, and b_phi has ones at fb_i(phi)-1. A_phi is always
    invertible, and w_t(s) = Phi(t, s+1) b_s is the state at t left by a unit
    input at s.

    At each time t, take the columns w_t(t-1), w_t(t-2), ... newest first
    and keep every one that is independent of those kept before, until M
    are kept. This basis J_t gives each kept input time s a coordinate
    z_s = d_t^s x, with d_t^s the dual row. From t to t+1 the new input t
    joins J and exactly one member leaves: the oldest one in the expansion
    of b_t. Its coordinate is then added to newer coordinates only, so no
    coordinate ever depends on a newer input.

    Let r(s) be the last time at which s is still in J. The gain
    k_s = d_{r(s)}^s Phi(r(s), s) sets u(s) so that z_s is zero when s
    leaves J. Coordinates of tail inputs therefore leave at zero and never
    disturb older ones, and once every member of J at the tail start has
    left, every coordinate is zero. tau(phi) is the step count at which that
    happens, and it is the smallest tail that zeroes every state from phi
    (the columns of tail inputs alone must span the state). When every
    M-step reachability matrix is invertible this is the flat-output
    design with r(s) = s + M and tau = M. Random codes with T near M need
    a few steps more at some phases.

    TMASK(phi) = k_phi. Returns (masks, tails) with masks as uint8 vectors
    of length M. Raises CodeError when the pair is not reachable.
    """
    fa = [row[0] for row in fwd]
    b = [input_vector(row, m) for row in fwd]
    horizon = 2 * m + 2 * t

    # Columns w_t(t-l) for l = 1..horizon, per phase of t
    window = np.zeros((m, horizon), dtype=np.uint8)
    columns = [None] * t
    for step in range(horizon + t):
        phase = step % t
        if step >= horizon and columns[phase] is None:
            columns[phase] = window.copy()
        moved = apply_a(window[:, : horizon - 1], fa[phase], m)
        window = np.concatenate([b[phase].reshape(m, 1), moved], axis=1)

    # Newest-first basis and dual rows per phase
    dual = [None] * t
    for phase in range(t):
        kept = []
        echelon = []
        for lag in range(1, horizon + 1):
            vector = columns[phase][:, lag - 1].copy()
            for pivot, row in echelon:
                if vector[pivot]:
                    vector ^= row
            nonzero = np.nonzero(vector)[0]
            if nonzero.size:
                echelon.append((nonzero[0], vector))
                kept.append(lag)
                if len(kept) == m:
                    break
        if len(kept) < m:
            raise CodeError("state not reachable at phase %d" % phase)
        basis = columns[phase][:, [lag - 1 for lag in kept]]
        rows = gf2_solve(basis.T, np.eye(m, dtype=np.uint8)).T
        dual[phase] = dict(zip(kept, rows))

    # Gain from the dual row at the time each input leaves the basis
    masks = []
    for phase in range(t):
        last = 0
        for lag in range(1, horizon + 1):
            if lag in dual[(phase + lag) % t]:
                if lag != last + 1:
                    raise CodeError("input re-entered the basis at phase %d" % phase)
                last = lag
        row = dual[(phase + last) % t][last].copy()
        for step in range(phase + last - 1, phase - 1, -1):
            row = row_times_a(row, fa[step % t], m)
        masks.append(row)

    tails = [closed_loop_length(m, t, fa, b, masks, phase) for phase in range(t)]
    return masks, tails


def closed_loop_length(m, t, fa, b, masks, phase, limit=None):
    limit = 2 * m + 2 * t if limit is None else limit
    state = np.eye(m, dtype=np.uint8)
    for steps in range(1, limit + 1):
        p = (phase + steps - 1) % t
        u = (masks[p].astype(np.int64) @ state) & 1
        state = apply_a(state, fa[p], m)
        state ^= np.outer(b[p], u).astype(np.uint8)
        if not state.any():
            return steps
    raise CodeError("closed loop from phase %d not zero after %d steps" % (phase, limit))


def mask_to_int(mask):
    value = 0
    for j, bit in enumerate(mask):
        if bit:
            value |= 1 << j
    return value


# ENCODER


class ChainEncoder:
    """Encoder of the specification, one column per lane."""

    def __init__(self, code, lanes):
        self.code = code
        self.lanes = lanes
        self.mask_bits = [
            np.array([(mask >> j) & 1 for j in range(code.m_max)], dtype=bool) for mask in code.tmask
        ]
        self.reset()

    def reset(self):
        self.f = np.zeros((self.code.m_max, self.lanes), dtype=np.uint8)
        self.head = 0
        self.phase = 0

    def state(self):
        return np.roll(self.f, -self.head, axis=0)

    def tail_bit(self):
        mask = self.mask_bits[self.phase]
        return np.bitwise_xor.reduce(self.state()[mask], axis=0) if mask.any() else np.zeros(self.lanes, np.uint8)

    def step(self, u):
        code = self.code
        m_max = code.m_max
        u = np.asarray(u, dtype=np.uint8)
        v = self.f[self.head].copy()
        self.f[self.head] = 0
        self.head = (self.head + 1) % m_max
        fa, fb1, fb2, fb3 = code.fwd[self.phase]
        for offset in (fb1, fb2, fb3):
            self.f[(self.head + offset - 1) % m_max] ^= u
        self.f[(self.head + fa - 1) % m_max] ^= v
        self.f[(self.head + code.m - 1) % m_max] ^= v
        self.phase = (self.phase + 1) % code.t
        return v

    def encode(self, u_steps):
        u_steps = np.asarray(u_steps, dtype=np.uint8).reshape(-1, self.lanes)
        v_steps = np.empty_like(u_steps)
        for index, u in enumerate(u_steps):
            v_steps[index] = self.step(u)
        return v_steps

    def terminate(self):
        steps = self.code.tail[self.phase]
        u_tail = np.empty((steps, self.lanes), dtype=np.uint8)
        v_tail = np.empty_like(u_tail)
        for index in range(steps):
            u_tail[index] = self.tail_bit()
            v_tail[index] = self.step(u_tail[index])
        return u_tail, v_tail


def encode_frame(code, u_data, terminated=True):
    """Encode one fresh chain of one frame. u_data is (steps, lanes) of 0/1."""
    u_data = np.asarray(u_data, dtype=np.uint8)
    if u_data.ndim == 1:
        u_data = u_data.reshape(-1, 1)
    encoder = ChainEncoder(code, u_data.shape[1])
    v_data = encoder.encode(u_data)
    if not terminated:
        return u_data, v_data, encoder.state()
    u_tail, v_tail = encoder.terminate()
    return np.concatenate([u_data, u_tail]), np.concatenate([v_data, v_tail]), encoder.state()


# PRE-STORE BANK MAP


def pre_store_nodes(code):
    """Nodes (class, bit phase) with read phase, q and W of each."""
    nodes = []
    for edge_class in range(4):
        for bit_phase in range(code.t):
            offset = code.fwd[bit_phase][edge_class]
            q = (bit_phase + offset) // code.t
            width = 1 << q.bit_length()
            nodes.append(
                {
                    "class": edge_class,
                    "phase": bit_phase,
                    "read_phase": (bit_phase + offset) % code.t,
                    "q": q,
                    "width": width,
                }
            )
    return nodes


def _color_search(edges, n_vertices, n_colors, rng, node_limit):
    count = len(edges)
    color = [-1] * count
    used_at = [[0] * n_colors for _ in range(n_vertices)]
    incident = [[] for _ in range(n_vertices)]
    for index, (u, v) in enumerate(edges):
        incident[u].append(index)
        incident[v].append(index)
    tie = rng.permutation(count)
    budget = [node_limit]

    def free_colors(index, opened):
        u, v = edges[index]
        limit = min(opened + 1, n_colors)
        return [c for c in range(limit) if not used_at[u][c] and not used_at[v][c]]

    def search(colored, opened):
        if colored == count:
            return True
        budget[0] -= 1
        if budget[0] < 0:
            return None
        best = None
        best_free = None
        for index in range(count):
            if color[index] >= 0:
                continue
            free = free_colors(index, opened)
            if best is None or len(free) < len(best_free) or (len(free) == len(best_free) and tie[index] < tie[best]):
                best, best_free = index, free
                if not free:
                    return False
        u, v = edges[best]
        for c in best_free:
            color[best] = c
            used_at[u][c] = used_at[v][c] = 1
            result = search(colored + 1, max(opened, c + 1))
            if result:
                return True
            color[best] = -1
            used_at[u][c] = used_at[v][c] = 0
            if result is None:
                return None
        return False

    result = search(0, 0)
    return color if result else result


def color_edges(edges, n_vertices, n_colors, rng, node_limit=20000, restarts=50):
    """Proper edge coloring of a multigraph, or None when none exists.

    Exact search that opens a new color only in order, so a failed search
    with budget left is a proof that n_colors is too few.
    """
    sys.setrecursionlimit(max(sys.getrecursionlimit(), 4 * len(edges) + 100))
    for _ in range(restarts):
        result = _color_search(edges, n_vertices, n_colors, rng, node_limit)
        if result is False:
            return None
        if result:
            return result
    raise CodeError("edge coloring search gave up")


def _kempe_balance(edges, color, weight, n_colors):
    load = [0] * n_colors
    for index, c in enumerate(color):
        load[c] += weight[index]
    improved = True
    while improved:
        improved = False
        for alpha in sorted(range(n_colors), key=lambda c: -load[c]):
            for beta in range(n_colors):
                if beta == alpha or load[alpha] - load[beta] <= 0:
                    continue
                for component in _kempe_components(edges, color, alpha, beta):
                    delta = sum(weight[i] if color[i] == alpha else -weight[i] for i in component)
                    if delta > 0 and max(load[alpha] - delta, load[beta] + delta) < max(load[alpha], load[beta]):
                        for i in component:
                            color[i] = beta if color[i] == alpha else alpha
                        load[alpha] -= delta
                        load[beta] += delta
                        improved = True
    return color


def _kempe_components(edges, color, alpha, beta):
    members = [i for i, c in enumerate(color) if c in (alpha, beta)]
    by_vertex = {}
    for i in members:
        for vertex in edges[i]:
            by_vertex.setdefault(vertex, []).append(i)
    seen = set()
    for start in members:
        if start in seen:
            continue
        component = []
        stack = [start]
        seen.add(start)
        while stack:
            i = stack.pop()
            component.append(i)
            for vertex in edges[i]:
                for j in by_vertex[vertex]:
                    if j not in seen:
                        seen.add(j)
                        stack.append(j)
        yield component


def build_bankmap(code, rng, n_banks=N_PRE_BANKS):
    """Color, balance and place the pre-store nodes. Returns (rows, bank_words)."""
    nodes = pre_store_nodes(code)
    edges = [(node["phase"], node["read_phase"]) for node in nodes]
    color = color_edges(edges, code.t, n_banks, rng)
    if color is None:
        raise CodeError("pre-store needs more than %d banks" % n_banks)
    weight = [node["width"] for node in nodes]
    color = _kempe_balance(edges, color, weight, n_banks)

    # Word placement, widest first
    base = [0] * len(nodes)
    fill = [0] * n_banks
    for index in sorted(range(len(nodes)), key=lambda i: (-weight[i], i)):
        bank = color[index]
        base[index] = fill[bank]
        fill[bank] += weight[index]
    if max(fill) > code.m_max:
        raise CodeError("pre-store bank needs %d words, depth is %d" % (max(fill), code.m_max))

    lookup = {(node["class"], node["phase"]): index for index, node in enumerate(nodes)}
    rows = []
    for phase in range(code.t):
        row = []
        for edge_class in range(4):
            index = lookup[(edge_class, phase)]
            row.append([color[index], base[index], weight[index].bit_length() - 1, 0])
        for edge_class in range(4):
            d = code.delay[phase][edge_class]
            bit_phase = (phase - d) % code.t
            index = lookup[(edge_class, bit_phase)]
            row.append([color[index], base[index], weight[index].bit_length() - 1, (bit_phase + d) // code.t])
        rows.append(row)
    return rows, fill


def bankmap_errors(code, periods=None):
    """Replay the pre-store address streams of a fresh chain from the rows."""
    errors = []
    rows = code.bankmap
    widest = max(1 << entry[2] for row in rows for entry in row)
    periods = periods if periods is not None else 2 * widest + 8
    live = {}
    for period in range(periods):
        for phase in range(code.t):
            time = period * code.t + phase
            row = rows[phase]
            banks = [entry[0] for entry in row]
            if len(set(banks)) != 8:
                errors.append("phase %d uses a bank twice: %s" % (phase, banks))
                return errors
            for k, (bank, base, log2_w, q) in enumerate(row):
                width = 1 << log2_w
                if bank >= code.n_pre_banks or base + width > code.m_max:
                    errors.append("phase %d access %d outside the store" % (phase, k))
                    return errors
                address = (bank, base + ((period - q) % width))
                edge_class = k % 4
                if k < 4:
                    if address in live:
                        errors.append("time %d class %d overwrites live word %s" % (time, edge_class, address))
                        return errors
                    live[address] = (edge_class, time)
                else:
                    bit_time = time - code.delay[phase][edge_class]
                    if bit_time < 0:
                        continue
                    got = live.pop(address, None)
                    if got != (edge_class, bit_time):
                        errors.append(
                            "time %d class %d read %s holds %s, expected bit %d" % (time, edge_class, address, got, bit_time)
                        )
                        return errors
    return errors


# SLOT IMAGE


def slot_words(code):
    words = {}
    words[W_PARAM] = (code.m & 0xFF) | ((code.t & 0x7F) << 8)
    words[W_PUNCT] = sum((pattern & 0xF) << (4 * rate) for rate, pattern in enumerate(code.punct))
    for phase in range(code.t):
        a, b1, b2, b3 = code.delay[phase]
        words[W_DELAY + 4 * phase] = a | (b1 << 8) | (b2 << 16) | (b3 << 24)
        fa, fb1, fb2, fb3 = code.fwd[phase]
        words[W_FWD + 4 * phase] = fa | (fb1 << 8) | (fb2 << 16) | (fb3 << 24)
        words[W_TAIL + 4 * phase] = code.tail[phase] & 0x1FF
        for w in range(tmask_words(code.m_max)):
            words[W_TMASK + 4 * phase + w] = (code.tmask[phase] >> (32 * w)) & 0xFFFFFFFF
        for k, (bank, base, log2_w, q) in enumerate(code.bankmap[phase]):
            words[W_BANKMAP + 8 * phase + k] = (bank & 0xF) | ((base & 0xFF) << 4) | ((log2_w & 7) << 12) | ((q & 0x7F) << 16)
    return sorted(words.items())


def read_slot_hex(path):
    words = {}
    for line in Path(path).read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            index, data = line.split()
            words[int(index, 16)] = int(data, 16)
    return words


def code_from_slot(words, m_max, name="slot"):
    """Rebuild a Code from slot words, as the hardware would see them."""
    param = words[W_PARAM]
    m, t = param & 0xFF, (param >> 8) & 0x7F
    punct = [(words[W_PUNCT] >> (4 * rate)) & 0xF for rate in range(4)]

    def bytes4(word):
        return [(word >> shift) & 0xFF for shift in (0, 8, 16, 24)]

    delay = [bytes4(words[W_DELAY + 4 * p]) for p in range(t)]
    fwd = [bytes4(words[W_FWD + 4 * p]) for p in range(t)]
    tail = [words[W_TAIL + 4 * p] & 0x1FF for p in range(t)]
    tmask = []
    for p in range(t):
        value = 0
        for w in range(tmask_words(m_max)):
            value |= words[W_TMASK + 4 * p + w] << (32 * w)
        tmask.append(value & ((1 << m_max) - 1))
    bankmap = []
    for p in range(t):
        row = []
        for k in range(8):
            word = words[W_BANKMAP + 8 * p + k]
            row.append([word & 0xF, (word >> 4) & 0xFF, (word >> 12) & 7, (word >> 16) & 0x7F])
        bankmap.append(row)
    return Code(name=name, m_max=m_max, m=m, t=t, delay=delay, fwd=fwd, tail=tail, tmask=tmask, punct=punct, bankmap=bankmap)
