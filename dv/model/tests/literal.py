# Literal scalar forms of the search stage and tdm_llr for cross-checks
from tdm_model import constellation as con
from tdm_model.fixed import rnd, sat, usat


def stage_literal(level, survivors, y_red, state, job, c_eff, watchdog_limit):
    layers = state.layers
    j = level // 2
    r = int(state.R_red[j][j][0])
    mant, shift = state.rcp_red[j]
    row = {}
    for k in range(level + 1, 2 * layers):
        z = state.R_red[j][k // 2]
        if level % 2 == 0:
            row[k] = int(z[0]) if k % 2 == 0 else -int(z[1])
        else:
            row[k] = int(z[1]) if k % 2 == 0 else int(z[0])

    width = min(8, max(job.pam(layer) for layer in range(layers)))
    pm_best = survivors[0][0]
    entries = []
    for index, (pm, sym) in enumerate(survivors):
        b = sat(int(y_red[level]) - sum(row[k] * sym[k] for k in row), 20)
        cen = sat(rnd(b * mant, 19 + shift), 18)
        x0 = (cen + 128) >> 8
        direction = 1 if cen - x0 * 256 >= 0 else -1
        if level == 2 * layers - 1:
            count = job.m
        elif not job.adaptive_en:
            count = width
        else:
            exceeded = sum(1 for k in range(1, width)
                           if 16 * 2 * layers * pm > k * (level + 2) * c_eff * pm_best)
            count = width - exceeded
        entries.append((pm, sym, b, x0, direction, count))

    candidates = []
    position = 0
    fired = False
    limit = 8 * max(1, watchdog_limit)
    for t in range(max(entry[5] for entry in entries)):
        for index, (pm, sym, b, x0, direction, count) in enumerate(entries):
            if t >= count:
                continue
            if position >= limit:
                fired = True
                position += 1
                continue
            if t == 0:
                x = x0
            elif t % 2:
                x = x0 + direction * ((t + 1) // 2)
            else:
                x = x0 - direction * (t // 2)
            x = sat(x, 10)
            e = sat(b - r * x, 20)
            metric = usat(pm + ((e * e) >> 4), 32)
            new_sym = list(sym)
            new_sym[level] = x
            candidates.append(((metric, position), tuple(new_sym)))
            position += 1
    candidates.sort(key=lambda item: item[0])
    kept = candidates[:min(job.m, len(candidates))]
    return [(key[0], sym) for key, sym in kept], fired


def llr_literal(state, y0, symbol_list, job, llr_clip):
    layers = state.layers
    results = []
    clip_count = 0
    for sym in symbol_list:
        v = [(sym[2 * j], sym[2 * j + 1]) for j in range(layers)]
        u = []
        for j in range(layers):
            acc_re = acc_im = 0
            for k in range(layers):
                t = state.T[j][k]
                acc_re += int(t[0]) * v[k][0] - int(t[1]) * v[k][1]
                acc_im += int(t[0]) * v[k][1] + int(t[1]) * v[k][0]
            half = job.pam(state.perm[j]) // 2
            parts = []
            for part in (acc_re, acc_im):
                clipped = min(max(part, -half), half - 1)
                clip_count += clipped != part
                parts.append(clipped)
            u.append(tuple(parts))
        s = [(2 * a + 1, 2 * b + 1) for a, b in u]
        d = 0
        for j in range(layers):
            acc_re = int(y0[j][0])
            acc_im = int(y0[j][1])
            for k in range(j, layers):
                rr = state.R[j][k]
                acc_re -= int(rr[0]) * u[k][0] - int(rr[1]) * u[k][1]
                acc_im -= int(rr[0]) * u[k][1] + int(rr[1]) * u[k][0]
            e_re = sat(acc_re, 20)
            e_im = sat(acc_im, 20)
            d += ((e_re * e_re) >> 4) + ((e_im * e_im) >> 4)
            d -= state.reg[j] * (s[j][0] ** 2 + s[j][1] ** 2)
        bits = {}
        for j in range(layers):
            layer = state.perm[j]
            bits[layer] = list(con.demap_symbols([s[j]], job.mods[layer])[0])
        flat = [bit for layer in range(layers) for bit in bits[layer]]
        results.append((d, flat))
    best = min(range(len(results)), key=lambda n: (results[n][0], n))
    d_best, best_bits = results[best]
    mant, shift = state.gain
    out = []
    for index, beta in enumerate(best_bits):
        others = [d for d, flat in results if flat[index] != beta]
        if not others:
            magnitude = llr_clip
        else:
            diff = min(min(others) - d_best, (1 << 27) - 1)
            magnitude = min(llr_clip, max(1, rnd(diff * mant, shift)))
        out.append(magnitude if beta == 0 else -magnitude)
    return out + [0] * (64 - len(out)), clip_count, best
