"""Plain-Python decoder written separately from vy_model.ems, to cross-check it."""

from vy_model.gf import INV, MUL

NM = 6


def select(v):
    order = sorted((v[x], x) for x in range(16) if v[x] is not None)[:NM]
    return [x for _, x in order], [val for val, _ in order]


def expand(lst, gamma):
    sym, llr = lst
    out = [min(llr[NM - 1] + gamma, 63)] * 16
    for s, l in zip(sym, llr):
        out[s] = l
    return out


def norm(u):
    low = min(u)
    return [min(x - low, 127) for x in u]


def trunc(v):
    sym, llr = select(v)
    return sym, [min(x, 63) for x in llr]


def ecn(a, b):
    merged = [None] * 16
    for sa, la in zip(*a):
        for sb, lb in zip(*b):
            s = min(la + lb, 63)
            x = sa ^ sb
            if merged[x] is None or s < merged[x]:
                merged[x] = s
    return select(merged)


def check_node(lists):
    d = len(lists)
    fwd = [lists[0]]
    for e in range(1, d - 1):
        fwd.append(ecn(fwd[-1], lists[e]))
    bwd = {d - 1: lists[d - 1]}
    for e in range(d - 2, 0, -1):
        bwd[e] = ecn(bwd[e + 1], lists[e])
    out = [bwd[1]]
    for e in range(1, d - 1):
        out.append(ecn(fwd[e - 1], bwd[e + 1]))
    out.append(fwd[d - 2])
    return out


def channel_list(t4):
    hard = sum(1 << b for b in range(4) if t4[b] < 0)
    cost = []
    for x in range(16):
        c = sum(abs(t4[b]) for b in range(4) if ((x ^ hard) >> b) & 1)
        cost.append(min(c, 63))
    return select(cost), hard


def decode(profile, t, gamma_ch, gamma_c2v, iter_max):
    """t: list of 9216 table values. Returns (success, iterations, decisions, hard)."""
    ch = []
    hard = []
    for j in range(2304):
        lst, h = channel_list([max(v, -31) for v in t[4 * j:4 * j + 4]])
        ch.append(lst)
        hard.append(h)
    first = {}
    last = {}
    for r, row in enumerate(profile.rows):
        for e in row:
            first.setdefault(e.col, r)
            last[e.col] = r
    post = {}
    c2v = {}
    dec = [0] * 2304
    limit = max(1, iter_max)
    for it in range(1, limit + 1):
        for r, row in enumerate(profile.rows):
            for i in range(64):
                ws, vs = [], []
                for e, ent in enumerate(row):
                    j = 64 * ent.col + (i + ent.shift) % 64
                    if it == 1 and first[ent.col] == r:
                        p = expand(ch[j], gamma_ch)
                    else:
                        p = post[j]
                    if it == 1:
                        w = norm(p)
                    else:
                        eo = expand(c2v[(r, e, i)], gamma_c2v)
                        w = norm([a - b for a, b in zip(p, eo)])
                    ws.append(w)
                    s, l = trunc(w)
                    vs.append(([int(MUL[ent.coef, x]) for x in s], l))
                cs = check_node(vs)
                for e, ent in enumerate(row):
                    j = 64 * ent.col + (i + ent.shift) % 64
                    s = [int(MUL[INV[ent.coef], x]) for x in cs[e][0]]
                    new = (s, cs[e][1])
                    p = norm([a + b for a, b in zip(ws[e], expand(new, gamma_c2v))])
                    post[j] = p
                    c2v[(r, e, i)] = new
                    dec[j] = p.index(0)
        ok = True
        for row in profile.rows:
            for i in range(64):
                acc = 0
                for ent in row:
                    acc ^= int(MUL[ent.coef, dec[64 * ent.col + (i + ent.shift) % 64]])
                ok &= acc == 0
        if ok or it == limit:
            return ok, it, list(dec), hard
