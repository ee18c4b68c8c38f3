"""Layer schedule: stall algorithm, iteration time and decode timeline."""

from dataclasses import dataclass

D = 28
T_HEAD = 2
T_TAIL_BASE = 30
T_IN = 1
T_CONV = 160
BEATS_PER_PAGE = 72
CONV_CYCLES = 144
NEG_INF = float("-inf")


def requirements(row_columns, d=D):
    """req[q][r], the lower bound on the issue distance from layer q to layer r."""
    m = len(row_columns)
    deg = [len(cols) for cols in row_columns]
    pos = [{c: e for e, c in enumerate(cols)} for cols in row_columns]
    req = [[NEG_INF] * m for _ in range(m)]
    for r in range(m):
        for k in range(1, m + 1):
            q = (r - k) % m
            bound = NEG_INF
            for c, e_r in pos[r].items():
                e_q = pos[q].get(c)
                if e_q is not None:
                    bound = max(bound, 8 * deg[q] - 4 * (e_q + e_r) + d - 4)
            if k == m:
                bound = max(bound, 8 * deg[r] + d - 7)
            if k == 1:
                bound = max(bound, 8 * deg[q] - 4 * deg[r])
            req[q][r] = bound
    return req


def stalls(row_columns, d=D):
    """Stall S[r] before every layer, by the fixed algorithm of the specification."""
    m = len(row_columns)
    deg = [len(cols) for cols in row_columns]
    req = requirements(row_columns, d)
    s = [0] * m
    changed = True
    while changed:
        changed = False
        for r in range(m):
            for k in range(1, m + 1):
                q = r - k
                base = sum(4 * deg[(q + j) % m] for j in range(k))
                base += sum(s[(q + j) % m] for j in range(1, k))
                need = req[q % m][r] - base
                if need > s[r]:
                    s[r] = need
                    changed = True
    return s


def t_iter(row_columns, d=D):
    return sum(4 * len(cols) for cols in row_columns) + sum(stalls(row_columns, d))


@dataclass(frozen=True)
class Timing:
    """Per-profile constants, as PROF_TIMING reports them."""

    t_iter: int
    t_head: int
    t_tail: int
    t_conv: int
    k_cols: int
    stalls: tuple
    t_in: int = T_IN

    @property
    def t_fixed(self):
        return self.t_in + self.t_conv + self.t_head + self.t_tail

    def latency(self, iterations):
        """First output beat after the last accepted input beat of an idle block."""
        return self.t_fixed + iterations * self.t_iter

    def decode_cycles(self, iterations):
        """Y + 1 - s of one decode."""
        return self.t_head + iterations * self.t_iter + self.t_tail - 1

    def line(self, slot):
        """The profile's line of timing.txt."""
        return (f"PROFILE {slot} {self.t_iter} {self.t_head} {self.t_tail} {self.t_in} {self.t_conv} "
                f"{self.k_cols}")


def profile_timing(profile, d=D):
    cols = [profile.columns(r) for r in range(profile.m)]
    s = stalls(cols, d)
    return Timing(
        t_iter=sum(4 * len(c) for c in cols) + sum(s),
        t_head=T_HEAD,
        t_tail=4 * profile.degrees[-1] + T_TAIL_BASE,
        t_conv=T_CONV,
        k_cols=profile.k,
        stalls=tuple(s),
        t_in=T_IN,
    )


@dataclass
class DecodeTimes:
    e: int
    page: int
    r: int
    s: int
    y: int
    first_beat: int


def timeline(reads, pages=2):
    """Decode timeline of reads given in decode order.

    Every read is a dict with e (cycle in which the port accepts its last beat),
    timing (a Timing), iterations and beats (payload plus status beats of its packet).
    The output is assumed ready in every cycle, so a packet occupies the output buffer
    from its end decision until its last beat has left.
    """
    page_free = [None] * pages
    y_prev = None
    out_free = None
    result = []
    for rd in reads:
        page = min(range(pages), key=lambda p: (NEG_INF if page_free[p] is None else page_free[p], p))
        held = NEG_INF if page_free[page] is None else page_free[page]
        timing = rd["timing"]
        r = max(rd["e"] + timing.t_in, held) + timing.t_conv
        s = r if y_prev is None else max(r, y_prev + 1)
        y = s + timing.t_head + rd["iterations"] * timing.t_iter + timing.t_tail - 2
        if out_free is not None and y < out_free:
            y = out_free
        first = y + 2
        out_free = first + rd["beats"]
        page_free[page] = y
        y_prev = y
        result.append(DecodeTimes(e=rd["e"], page=page, r=int(r), s=int(s), y=int(y), first_beat=int(first)))
    return result


def estimate_traffic(reads, pages=2):
    """Rough cycle count of a stream of step-0 reads with out_ready high.

    Every read is a dict with gap, timing, iterations and beats. The input is assumed
    to stall after each read until its conversion has read the strobe-count memory,
    plus a few cycles of handshake slack. The result is for planning simulation time
    and is not checked against the RTL.
    """
    slack = 4
    page_free = [None] * pages
    y_prev = None
    out_free = None
    ready_at = 0
    last_out = 0
    for rd in reads:
        start = ready_at + rd["gap"]
        e = start + BEATS_PER_PAGE - 1
        page = min(range(pages), key=lambda p: (NEG_INF if page_free[p] is None else page_free[p], p))
        held = NEG_INF if page_free[page] is None else page_free[page]
        conv_start = max(e + T_IN, held)
        ready_at = conv_start + CONV_CYCLES + slack
        r = conv_start + T_CONV
        s = r if y_prev is None else max(r, y_prev + 1)
        timing = rd["timing"]
        y = s + timing.t_head + rd["iterations"] * timing.t_iter + timing.t_tail - 2
        if out_free is not None and y < out_free:
            y = out_free
        out_free = y + 2 + rd["beats"]
        page_free[page] = y
        y_prev = y
        last_out = out_free
    return int(last_out)
