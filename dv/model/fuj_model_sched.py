import fuj_model as fm

MODE_STRICT = 0
MODE_WORK_CONSERVING = 1

NSB = 4
SB_NAMES = ("L3", "U3", "L5", "U5")

OUT_UPDATE = 0
OUT_IDLE = 1
OUT_ORX_LOST = 2
OUT_RECONFIG = 4
OUT_NAMES = ("UPDATE", "IDLE", "ORX_LOST", "STREAM_GAP", "RECONFIG", "LOW_SIGNAL",
             "ORX_TIMEOUT", "ORX_TAG", "ORX_CLIP", "ALIGN_FAIL", "SOLVE_FAIL", "NORM_FAIL",
             "OVERRUN", "ROLLBACK")
COUNTED = frozenset(range(6, 14))

SLOT_LEN_RESET = 40960
FAIL_LIMIT_RESET = 4

# REGISTER OFFSETS
G_MODE = 0x008
G_FRAME_LEN = 0x00C
G_SLOT_LEN = 0x010
G_FRAME_COMMIT = 0x014
G_FRAME_TABLE = 0x100
C_CTRL = 0x000
C_COMMIT = 0x004
C_QUAR_RELEASE = 0x018
C_FAIL_LIMIT = 0x06C
C_NCO3 = 0x044
C_NCO5 = 0x048
C_XTAP = fm.XTAP_BASE
C_ITAP = fm.ITAP_BASE
C_TAP_END = fm.ITAP_BASE + fm.NSB * fm.TAP_SB_STRIDE


def strobe_mask(strb):
    return sum(0xFF << (8 * i) for i in range(4) if strb >> i & 1)


class Frame:
    def __init__(self, frame_slots):
        self.mode = MODE_STRICT
        self.frame_len = frame_slots
        self.slot_len = SLOT_LEN_RESET
        self.table = [0] * frame_slots

    def copy(self):
        f = Frame(len(self.table))
        f.mode, f.frame_len, f.slot_len, f.table = self.mode, self.frame_len, self.slot_len, list(
            self.table)
        return f


class Chain:
    def __init__(self):
        self.ctrl = 0
        self.fail_limit_shadow = FAIL_LIMIT_RESET
        self.fail_limit = FAIL_LIMIT_RESET
        self.fail_cnt = 0
        self.quarantined = False
        self.last_sb = NSB - 1  # L3 comes first after a reset


def pair_of_setting(off):
    """Pair whose reconfiguration a forward setting makes, or None."""
    if off == C_NCO3:
        return 0
    if off == C_NCO5:
        return 1
    if C_XTAP <= off < C_TAP_END:
        return fm.PAIR_OF_SB[(off - C_XTAP) % (C_ITAP - C_XTAP) // fm.TAP_SB_STRIDE]
    return None


def reconfigurations(writes, n_chain, apply_edge):
    """(chain, application edge, pairs) of every commit that changes a pair's
    NCO frequency or taps. writes are (cycle, addr, data, strb, err) sorted by
    cycle; apply_edge(c, t) gives the edge of the first even beat of chain c
    entered after cycle t. A commit takes every shadow value written in an
    access that completes before its application cycle, and commits that
    meet one application merge."""
    shadow = [dict() for _ in range(n_chain)]
    active = [dict() for _ in range(n_chain)]
    events = []
    chain_writes = [[] for _ in range(n_chain)]
    for x in writes:
        c = (x[1] >> 12) - 1
        if 0 <= c < n_chain and not x[4]:
            chain_writes[c].append(x)
    for c in range(n_chain):
        last_apply = None
        ws = chain_writes[c]
        for t, addr, data, strb, err in ws:
            off = addr & 0xFFC
            if off != C_COMMIT or not (strb & 1 and data & 1):
                continue
            ta = apply_edge(c, t)
            if ta is None or ta == last_apply:
                continue
            last_apply = ta
            for t2, addr2, data2, strb2, _ in ws:
                if t2 >= ta:
                    break
                off2 = addr2 & 0xFFC
                if pair_of_setting(off2) is None:
                    continue
                width = 0xFFFFFFFF if off2 in (C_NCO3, C_NCO5) else 0xFFFF
                mask = strobe_mask(strb2) & width
                old = shadow[c].get(off2, 0)
                shadow[c][off2] = old & ~mask | data2 & mask
            pairs = set()
            for off2, v in shadow[c].items():
                if active[c].get(off2, 0) != v:
                    pairs.add(pair_of_setting(off2))
            active[c] = dict(shadow[c])
            if pairs:
                events.append((c, ta, frozenset(pairs)))
    return events


# Cycles are edge indexes from the bench's anchor, the first clk_dp edge after
# rst_dp_n rises. The outcome of an owned slot is not the scheduler's to
# predict, so run() takes it as the block reported it and derives the failure
# count and quarantine from it.
class SchedModel:
    def __init__(self, n_chain, frame_slots, fifth_en=1, origin=2):
        self.n_chain = n_chain
        self.frame_slots = frame_slots
        self.built = [True, True, bool(fifth_en), bool(fifth_en)]
        self.origin = origin
        self.active = Frame(frame_slots)
        self.shadow = Frame(frame_slots)
        self.commit_pending = False
        self.commit_cycle = None
        self.chains = [Chain() for _ in range(n_chain)]
        self.notes = []

    # REGISTER WRITES
    def write(self, t, addr, data, strb, err):
        """Apply one completed write. A write answered with pslverr changes nothing."""
        if err:
            return
        window = addr >> 12
        off = addr & 0xFFC
        mask = strobe_mask(strb)
        if window == 0:
            self.write_global(t, off, data, mask, strb)
            return
        c = window - 1
        if c >= self.n_chain:
            return
        ch = self.chains[c]
        if off == C_CTRL:
            ch.ctrl = (ch.ctrl & ~mask | data & mask) & 0xF1
        elif off == C_FAIL_LIMIT:
            v = (ch.fail_limit_shadow & ~mask | data & mask) & 0xF
            if 1 <= v <= 15:
                ch.fail_limit_shadow = v
        elif off == C_COMMIT and strb & 1 and data & 1:
            # applied at the chain's next boundary beat, a few cycles later
            ch.fail_limit = ch.fail_limit_shadow
        elif off == C_QUAR_RELEASE and strb & 1 and data & 1:
            if ch.quarantined:
                ch.quarantined = False
                ch.fail_cnt = 0

    def write_global(self, t, off, data, mask, strb):
        s = self.shadow
        if off == G_MODE:
            s.mode = (s.mode & ~mask | data & mask) & 1
        elif off == G_FRAME_LEN:
            v = (s.frame_len & ~mask | data & mask) & 0x3F
            if 1 <= v <= self.frame_slots:
                s.frame_len = v
        elif off == G_SLOT_LEN:
            v = (s.slot_len & ~mask | data & mask) & 0xFFFF
            if 16384 <= v <= 65535:
                s.slot_len = v
        elif off == G_FRAME_COMMIT and strb & 1 and data & 1:
            self.commit_pending = True
            self.commit_cycle = t
        elif G_FRAME_TABLE <= off < G_FRAME_TABLE + 4 * self.frame_slots:
            i = (off - G_FRAME_TABLE) >> 2
            s.table[i] = (s.table[i] & ~mask | data & mask) & 0xF

    # READINESS AND OWNER
    def sub_bands(self, c):
        en = self.chains[c].ctrl >> 4 & 0xF
        return [s for s in range(NSB) if en >> s & 1 and self.built[s]]

    def ready(self, c):
        ch = self.chains[c]
        return bool(ch.ctrl & 1) and not ch.quarantined and bool(self.sub_bands(c))

    def entry_chain(self, i):
        e = self.active.table[i]
        if not e & 8 or (e & 7) >= self.n_chain:
            return None
        return e & 7

    def owner(self, i):
        f = self.active
        if f.mode == MODE_STRICT:
            c = self.entry_chain(i)
            return c if c is not None and self.ready(c) else None
        for j in list(range(i, f.frame_len)) + list(range(0, f.frame_len)):
            c = self.entry_chain(j)
            if c is not None and self.ready(c):
                return c
        return None

    def next_sb(self, c):
        en = self.sub_bands(c)
        last = self.chains[c].last_sb
        for k in range(1, NSB + 1):
            s = (last + k) % NSB
            if s in en:
                return s
        return None

    # OUTCOMES
    def record(self, c, outcome):
        ch = self.chains[c]
        if outcome in COUNTED:
            ch.fail_cnt = min(ch.fail_cnt + 1, 15)
            if ch.fail_cnt >= ch.fail_limit and not ch.quarantined:
                ch.quarantined = True
        elif outcome == OUT_UPDATE:
            ch.fail_cnt = 0

    # RUN
    def run(self, writes, outcome_of, t_end, apply_edge=None, obs_resets=()):
        """writes: (cycle, addr, data, strb, err) sorted by cycle.
        outcome_of(k, slot): reported outcome of owned slot k, or None.
        apply_edge(c, t): see reconfigurations(); without it no slot is
        marked as reconfigured.
        obs_resets: (first, last) cycles in which the observation crossing
        is closed. An owned slot that holds any of them ends ORX_LOST unless
        it is reconfigured, and the slot after it is left alone.
        Returns the list of slots that start before t_end."""
        recon = [] if apply_edge is None else reconfigurations(writes, self.n_chain, apply_edge)
        slots = []
        w = 0
        t = self.origin
        i = 0
        frame = 0
        k = 0
        while t < t_end:
            # the owner is decided in the last cycle of the slot before, from
            # values written in accesses that completed before that cycle
            while w < len(writes) and writes[w][0] < t - 1:
                self.write(*writes[w])
                w += 1
            if i == 0 and k > 0 and self.commit_pending:
                self.active = self.shadow.copy()
                self.commit_pending = False
            f = self.active
            owner = self.owner(i)
            sb = self.next_sb(owner) if owner is not None else None
            entry = self.entry_chain(i)
            slot = {
                "k": k, "start": t, "len": f.slot_len, "frame": frame, "index": i,
                "mode": f.mode, "frame_len": f.frame_len, "owner": owner, "sb": sb,
                "entry": entry, "commit_pending": self.commit_pending,
                "quarantined": [ch.quarantined for ch in self.chains],
                "fail_cnt": [ch.fail_cnt for ch in self.chains],
            }
            if owner is not None:
                # R4-10: a reconfiguration of the slot's pair applied in any
                # cycle of the slot, the last included, makes it RECONFIG
                slot["reconfig"] = any(c == owner and sb // 2 in pairs and
                                       t <= ta <= t + f.slot_len - 1 for c, ta, pairs in recon)
                slot["orx_lost"] = any(first <= t + f.slot_len - 1 and last >= t
                                       for first, last in obs_resets)
                self.chains[owner].last_sb = sb
                out = outcome_of(k, slot)
                # The reset is taken to fall before any other outcome of the
                # slot, which the bench arranges.
                if slot["orx_lost"] and not slot["reconfig"]:
                    out = OUT_ORX_LOST
                slot["outcome"] = out
                if out is None:
                    self.notes.append(f"slot {k}: outcome of chain {owner} unknown")
                else:
                    self.record(owner, out)
            else:
                idle_chain = entry if entry is not None and not self.chains[entry].quarantined else None
                slot["idle_chain"] = idle_chain
                slot["outcome"] = OUT_IDLE
            slot["quarantined_after"] = [ch.quarantined for ch in self.chains]
            slot["fail_cnt_after"] = [ch.fail_cnt for ch in self.chains]
            slots.append(slot)
            t += f.slot_len
            k += 1
            i += 1
            if i >= f.frame_len:
                i = 0
                frame += 1
        # writes after the last decision still change the final state
        while w < len(writes):
            self.write(*writes[w])
            w += 1
        return slots


def slot_counts(slots, n_chain):
    """Owned slots of each chain per frame."""
    counts = {}
    for s in slots:
        row = counts.setdefault(s["frame"], [0] * n_chain)
        if s["owner"] is not None:
            row[s["owner"]] += 1
    return counts


def weights(table, frame_len, n_chain):
    w = [0] * n_chain
    for e in table[:frame_len]:
        if e & 8 and (e & 7) < n_chain:
            w[e & 7] += 1
    return w


# SELF-TEST
def _self_test():
    def strict(owners, slot_len=33000):
        m = SchedModel(4, 4, origin=0)
        m.active.frame_len = len(owners)
        m.active.slot_len = slot_len
        for i, c in enumerate(owners):
            m.active.table[i] = 8 | c
        for c in set(owners):
            m.chains[c].ctrl = 0x11
        return m

    def outcomes(m, resets, t_end):
        slots = m.run([], lambda k, s: OUT_UPDATE, t_end, obs_resets=resets)
        return [s["outcome"] for s in slots]

    # a reset inside the first slot, and one held over the boundary
    assert outcomes(strict([1, 0]), [(1000, 1005)], 66000) == [OUT_ORX_LOST, OUT_UPDATE]
    assert outcomes(strict([1, 0]), [(32990, 33005)], 66000) == [OUT_ORX_LOST, OUT_ORX_LOST]
    assert outcomes(strict([1, 0]), [(32990, 32999)], 66000) == [OUT_ORX_LOST, OUT_UPDATE]
    assert outcomes(strict([1, 0]), [(33000, 33000)], 66000) == [OUT_UPDATE, OUT_ORX_LOST]

    # a reset in an idle slot leaves the owned slot after it alone
    m = strict([1, 0])
    m.active.table[0] = 0
    assert outcomes(m, [(1000, 1005)], 66000) == [OUT_IDLE, OUT_UPDATE]
    assert m.chains[0].fail_cnt == 0
    print("fuj_model_sched self-test passed")


if __name__ == "__main__":
    _self_test()
