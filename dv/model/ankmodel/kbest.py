"""Real-valued K-best search over the 2 N_ANT layer stages of a build."""

import heapq
from dataclasses import dataclass, field

from .consts import (BRANCHES, E_W, N_ANT_FULL, PED_MAX, PED_SHIFT, U_W, ant_w, check_antennas, index_of,
                     level_of, pam_levels)


@dataclass
class Path:
    ped: int
    hist: list = field(default_factory=lambda: [0] * 2 * N_ANT_FULL)
    u_pend: int = 0
    parent: int = 0
    branch: int = 0
    level: int = 0


def order_table(L):
    rows = []
    levels = list(range(-(L - 1), L, 2))
    for region in range(L - 1):
        centre = region + 0.5
        rows.append(sorted(levels, key=lambda s: abs(centre - s)))
    return rows


_TABLES = {L: order_table(L) for L in (2, 4, 8, 16)}


def region_of(u, R, L):
    return sum(1 for k in range(1, L - 1) if abs(u) >= k * abs(R))


def branch_order(u, R, L):
    sign = (1 if u >= 0 else -1) * (1 if R >= 0 else -1)
    return [sign * s for s in _TABLES[L][region_of(u, R, L)]]


def expand(u, R, L, count):
    """First count branches of one path as (level, e) in table order."""
    return [(s, u - R * s) for s in branch_order(u, R, L)[:count]]


def symbol_of(path, pair, row_qam, row):
    qam = row_qam[row]
    s_i = level_of(path.hist[2 * pair - 2], qam)
    s_q = level_of(path.hist[2 * pair - 1], qam)
    return s_i, s_q


def row_u(path, z_re, z_im, slices, row_qam, nstreams, pair):
    m = nstreams - pair
    u_re = int(z_re[m])
    u_im = int(z_im[m])
    _, off_re, off_im = slices[pair - 1]
    for k in range(1, pair):
        s_i, s_q = symbol_of(path, pair - k, row_qam, m + k)
        u_re -= off_re[k - 1] * s_i - off_im[k - 1] * s_q
        u_im -= off_re[k - 1] * s_q + off_im[k - 1] * s_i
    return u_re, u_im


@dataclass
class Candidate:
    ped: int
    parent: int
    branch: int
    idx: int
    u_pend: int
    level: int


def stage_candidates(parents, stage, z_re, z_im, slices, row_qam, nstreams, k, penalty=None):
    """Branches of every parent in table order, one list per parent rank.

    The root stage gives one list whose branch n carries the candidate index (n, 0). penalty is
    the stage's table of prior penalties by level index, or None for none.
    """
    pair = (stage + 1) // 2
    first = stage % 2 == 1
    root = stage == 1
    lists = []

    # Pass-through beyond the stream count
    if pair > nstreams:
        return [[Candidate(p.ped, a, 0, 0, 0, 0)] for a, p in enumerate(parents)]

    m = nstreams - pair
    qam = row_qam[m]
    L = pam_levels(qam)
    R = slices[pair - 1][0]
    for a, parent in enumerate(parents):
        if first:
            u, pend = row_u(parent, z_re, z_im, slices, row_qam, nstreams, pair)
        else:
            u, pend = parent.u_pend, 0
        if not -(1 << (U_W - 1)) <= u < (1 << (U_W - 1)):
            raise OverflowError(f"u={u} exceeds {U_W} bits at stage {stage}")
        count = min(k, L) if root else min(BRANCHES[k][a], L)
        branches = []
        for n, (s, e) in enumerate(expand(u, R, L, count)):
            if not -(1 << (E_W - 1)) <= e < (1 << (E_W - 1)):
                raise OverflowError(f"e={e} exceeds {E_W} bits at stage {stage}")
            extra = penalty[index_of(s, qam)] if penalty else 0
            ped = min(parent.ped + ((e * e) >> PED_SHIFT) + extra, PED_MAX)
            parent_rank, branch = (n, 0) if root else (a, n)
            branches.append(Candidate(ped, parent_rank, branch, index_of(s, qam), pend, s))
        lists.append(branches)
    return lists


def sort_network(branches):
    """A path's branches by (PED, branch rank), as the per-path network orders them."""
    return sorted(branches, key=lambda c: (c.ped, c.branch))


def lanes(lists, stage):
    """Sorted lists that enter the merge tree: each path's branches after its network, or each
    root branch in a lane of its own."""
    if stage == 1:
        return [[c] for branches in lists for c in branches]
    return [sort_network(branches) for branches in lists]


def select(lanes_in, k):
    """K smallest candidates by (PED, candidate index) of lists that are each in that order."""
    return list(heapq.merge(*lanes_in, key=lambda c: (c.ped, c.parent, c.branch)))[:k]


def _stage(parents, stage, z_re, z_im, slices, row_qam, nstreams, k, penalty=None):
    lists = stage_candidates(parents, stage, z_re, z_im, slices, row_qam, nstreams, k, penalty)
    owner = {}
    for a, branches in enumerate(lists):
        for c in branches:
            owner[(c.parent, c.branch)] = parents[a]

    out = []
    for c in select(lanes(lists, stage), k):
        hist = list(owner[(c.parent, c.branch)].hist)
        hist[stage - 1] = c.idx
        out.append(Path(ped=c.ped, hist=hist, u_pend=c.u_pend, parent=c.parent, branch=c.branch, level=c.level))
    return out


def detect(z_re, z_im, slices, perm, row_qam, nstreams, k, n_ant=N_ANT_FULL, penalties=None):
    """Returns the final list and the list after every stage (ranks in order, valid paths only).

    A build of n_ant antennas has 2 n_ant stages, and a path 2 ANT_W history slots. Slots
    from 2 n_ant up stay zero. penalties holds the prior penalty table of every stage
    (prior.stage_tables), or is None for a packet without APRIORI.
    """
    check_antennas(nstreams, n_ant)
    paths = [Path(ped=0, hist=[0] * 2 * ant_w(n_ant))]
    stages = []
    for stage in range(1, 2 * n_ant + 1):
        penalty = penalties[stage - 1] if penalties else None
        paths = _stage(paths, stage, z_re, z_im, slices, row_qam, nstreams, k, penalty)
        stages.append(paths)
    return paths, stages


def _merge(first, second, keep, counter):
    out = []
    i = j = 0
    while len(out) < keep and (i < len(first) or j < len(second)):
        if i < len(first) and j < len(second):
            counter[0] += 1
            if second[j][0] < first[i][0]:
                out.append(second[j])
                j += 1
            else:
                out.append(first[i])
                i += 1
        elif i < len(first):
            out.append(first[i])
            i += 1
        else:
            out.append(second[j])
            j += 1
    return out


def paper_count(z_re, z_im, slices, row_qam, nstreams, k=4):
    """Hard-output search counted the paper's way, returns (branches, comparisons, best path)."""
    if k != 4:
        raise ValueError("the paper's counting is given for K=4")
    branches = 0
    comparisons = [0]
    layers = 2 * nstreams
    paths = [Path(ped=0)]

    for stage in range(1, layers + 1):
        pair = (stage + 1) // 2
        m = nstreams - pair
        qam = row_qam[m]
        L = pam_levels(qam)
        R = slices[pair - 1][0]

        per_path = []
        for a, parent in enumerate(paths):
            if stage % 2:
                u, pend = row_u(parent, z_re, z_im, slices, row_qam, nstreams, pair)
            else:
                u, pend = parent.u_pend, 0
            if stage == 1:
                count = min(k, L)
            elif stage == layers:
                count = 1
            else:
                count = min(BRANCHES[k][a], L)
            children = []
            for s, e in expand(u, R, L, count):
                hist = list(parent.hist)
                hist[stage - 1] = index_of(s, qam)
                ped = min(parent.ped + ((e * e) >> PED_SHIFT), PED_MAX)
                children.append((ped, Path(ped=ped, hist=hist, u_pend=pend, level=s)))
            branches += len(children)
            per_path.append(children)

        # Root needs no sort, the last layer only its least
        if stage == 1:
            paths = [c[1] for c in per_path[0]]
            continue
        if stage == layers:
            best = per_path[0][0]
            for children in per_path[1:]:
                comparisons[0] += 1
                if children[0][0] < best[0]:
                    best = children[0]
            paths = [best[1]]
            continue

        # Groups of two paths, then the final merge
        group1 = _merge(per_path[0], per_path[1], len(per_path[0]), comparisons)
        group2 = _merge(per_path[2], per_path[3], len(per_path[2]), comparisons)
        paths = [c[1] for c in _merge(group1, group2, k, comparisons)]

    return branches, comparisons[0], paths[0]


def search_notes(stages, nstreams):
    """Corners one vector's search met: equal PEDs among a stage's survivors and a saturated PED.

    Pass-through stages beyond the stream count are left out, because they only repeat
    the list of the last real stage.
    """
    real = stages[:2 * nstreams]
    tie = any(a.ped == b.ped for paths in real for a, b in zip(paths, paths[1:]))
    saturated = any(p.ped == PED_MAX for paths in real for p in paths)
    return {"ped_tie": tie, "ped_sat_stage": saturated}
