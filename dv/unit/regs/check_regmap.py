import argparse
import os
import re
import sys

import regmap_spec as spec

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

# Header prefixes that differ from the register name
PREFIX = {"FRAME_TABLE": "FRAME_ENTRY", "IRQ_STATUS": "IRQ"}

# Field keys for fields that the specification names in words, by position
FIELD_KEYS = {
    ("FRAME_COMMIT", 0): "APPLY",
    ("COMMIT", 0): "APPLY",
    ("QUAR_RELEASE", 0): "APPLY",
    ("SCHED_STATUS", 0): "FRAME_PEND",
    ("SCHED_STATUS", 1): "SLOT",
    ("SCHED_STATUS", 2): "OWNER",
    ("SCHED_STATUS", 3): "OWNER_VALID",
    ("FRAME_TABLE", 0): "CHAIN",
    ("FRAME_TABLE", 1): "VALID",
    ("LAST_OUTCOME", 0): "CODE",
    ("LAST_OUTCOME", 1): "SB",
    ("LAST_OUTCOME", 2): "VALID",
    ("DELAY", 0): "INT",
    ("DELAY", 1): "FRAC",
    ("DELAY", 2): "VALID",
    ("CFR_CTRL", 0): "STAGE1_BYPASS",
    ("CFR_CTRL", 1): "STAGE2_BYPASS",
    ("SWAP", 0): "SB",
    ("QUAR_STATUS", 0): None,
    ("IRQ_SUMMARY", 0): None,
}

# Macros for one field of a register whose value is a bit pattern of that
# field (SB_EN(s) is bit s of the field)
INDEXED_FIELD = {"FUJ_CTRL_SB_EN": ("CTRL", "SB_EN"), "FUJ_SWAP_SB": ("SWAP", "SB")}


class HeaderError(Exception):
    pass


# HEADER READING


def c_to_python(expr):
    expr = re.sub(r"\b(0[xX][0-9a-fA-F]+|\d+)[uUlL]+\b", r"\1", expr)
    expr = expr.replace("(unsigned)", "")
    expr = expr.replace("!", " not ").replace("&&", " and ").replace("||", " or ")
    expr = expr.replace(" not =", "!=")
    return expr


def read_header(path):
    """Macros of the header as {name: (params or None, python expression)}; any other line fails."""
    with open(path) as f:
        raw = f.read().split("\n")
    lines, buf, start = [], "", 0
    for i, ln in enumerate(raw, 1):
        if not buf:
            start = i
        if ln.endswith("\\"):
            buf += ln[:-1] + " "
            continue
        lines.append((start, buf + ln))
        buf = ""
    if buf:
        raise HeaderError(f"line {start}: continuation at the end of the file")
    macros, guard = {}, None
    for no, ln in lines:
        s = ln.strip()
        if not s or re.fullmatch(r"/\*[^*]*\*/", s):
            continue
        m = re.fullmatch(r"#ifndef (\w+)", s)
        if m and guard is None:
            guard = m.group(1)
            continue
        if s == "#endif" and guard:
            continue
        m = re.fullmatch(r"#define (\w+)(\(([\w, ]*)\))? +(.+)", s)
        if m:
            name, params, body = m.group(1), m.group(3), m.group(4)
            if name in macros:
                raise HeaderError(f"line {no}: {name} defined twice")
            macros[name] = ([p.strip() for p in params.split(",")] if params is not None else None,
                            c_to_python(body), no)
            continue
        if s == f"#define {guard}":
            continue
        raise HeaderError(f"line {no} not understood: {s}")
    return macros


class Evaluator:
    """Object macros are evaluated in the order of the header, which defines
    every name before its use."""

    def __init__(self, macros):
        self.macros = macros
        self.env = {}
        for name, (params, body, _) in macros.items():
            self.env[name] = self.eval(body) if params is None else self._function(params, body)

    def _function(self, params, body):
        def f(*args):
            if len(args) != len(params):
                raise HeaderError(f"{body}: {len(args)} arguments for {len(params)}")
            return self.eval(body, dict(zip(params, args)))
        return f

    def eval(self, body, local=None):
        try:
            return int(eval(body, {"__builtins__": {}}, dict(self.env, **(local or {}))))
        except HeaderError:
            raise
        except Exception as exc:
            raise HeaderError(f"cannot evaluate {body!r}: {exc}")

    def value(self, name, *args):
        params, body, _ = self.macros[name]
        return self.env[name] if params is None else self.env[name](*args)


# EXPECTED MACROS FROM THE SPECIFICATION


def field_list(reg):
    """(key, hi, lo) per listed field, keys in upper case as the header spells them."""
    out = []
    plain = re.sub(r"\[[SPKTi]\]", "", reg["base"])
    labels = re.split(r"\[\d+(?::\d+)?\]", reg["fields"])[1:]
    for k, ((hi, lo), label) in enumerate(zip(reg["bits"], labels)):
        key = FIELD_KEYS.get((plain, k), "")
        if key == "":
            m = re.match(r"\s*([A-Z][A-Z0-9_]+)\b", label)
            key = m.group(1) if m and not re.fullmatch(r"LSB|Q\d+", m.group(1)) else None
        if key is None and len(reg["bits"]) > 1 and (plain, k) not in FIELD_KEYS:
            raise spec.SpecError(f"{reg['base']} field [{hi}:{lo}] has no name: {label.strip()!r}")
        out.append((key, hi, lo))
    return out


def expected(regs, outcomes, text):
    """{macro: [(args, value, what)]} from the specification."""
    exp = {}

    def add(name, value, args=(), what=""):
        exp.setdefault(name, []).append((tuple(args), value, what))

    # windows
    m = re.search(r"chain ``c`` has a (\d+) KB window at\s+``0x([0-9a-f]+) \(c \+ 1\)``", text)
    if not m:
        raise spec.SpecError("chain window rule not found")
    size = int(m.group(2), 16)
    if size != int(m.group(1)) * 1024:
        raise spec.SpecError("chain window size and base disagree")
    add("FUJ_WINDOW_SIZE", size)
    add("FUJ_GLOBAL_BASE", int(re.search(r"global window is at ``0x([0-9a-f]+)``", text).group(1), 16))
    n_max = int(re.search(r"``N_CHAIN``\s+\d+\s+chains, 1 to (\d+)", text).group(1))
    add("FUJ_MAX_CHAINS", n_max)
    for c in range(n_max):
        add("FUJ_CHAIN_BASE", size * (c + 1), (c,), f"chain {c}")
        add("FUJ_CHAIN_REG", size * (c + 1) + 0x58, (c, 0x58), f"chain {c}")

    # sub-bands and pairs
    m = re.search(r"``S`` is the sub-band \(0 L3, 1 U3, 2 L5, 3 U5\) and ``P`` the pair \(0 third,\s+1 fifth\)", text)
    if not m:
        raise spec.SpecError("sub-band numbering not found")
    for k, sb in enumerate(("L3", "U3", "L5", "U5")):
        add(f"FUJ_SB_{sb}", k)
    add("FUJ_NUM_SB", 4)
    add("FUJ_PAIR_3", 0)
    add("FUJ_PAIR_5", 1)
    add("FUJ_NUM_PAIR", 2)

    # sizes, counted from the expanded register rows
    def count(base, letter):
        return len({r["index"][letter] for r in regs if r["base"] == base})
    add("FUJ_NUM_COEF", count("COEF[S][K][i]", "i"))
    add("FUJ_NUM_BANK", count("COEF[S][K][i]", "K"))
    add("FUJ_NUM_XTAP", count("XTAP[S][i]", "i"))
    add("FUJ_NUM_ITAP", count("ITAP[S][i]", "i"))
    add("FUJ_NUM_RTAP", count("RTAP[P][i]", "i"))
    add("FUJ_NUM_CFR_STAGE", count("CFR_THRESH[T]", "T"))
    add("FUJ_NUM_CFR_PULSE", count("CFR_PULSE[T][i]", "i"))
    m = re.search(r"``COEF_EXP\[S\]\[K\]``.*?word (\d+) of the bank", text)
    add("FUJ_COEF_EXP_WORD", int(m.group(1)))

    # offsets
    for r in regs:
        base = re.sub(r"\[[SPKTi]\]", "", r["base"])
        name = "FUJ_" + base
        if r["name"].endswith(".lo") or r["name"].endswith(".hi"):
            name += "_" + r["name"][-2:].upper()
        letters = re.findall(r"\[([SPKTi])\]", r["base"])
        add(name, r["off"], [r["index"][v] for v in letters], r["name"])

    # fields, resets and ranges, once per register row
    rows = {}
    for r in regs:
        rows.setdefault(r["base"], r)
    for base, r in rows.items():
        plain = re.sub(r"\[[SPKTi]\]", "", base)
        prefix = "FUJ_" + PREFIX.get(plain, plain)
        if r["name"].endswith(".lo"):
            hi = next(x for x in regs if x["name"] == r["name"][:-3] + ".hi")
            add(f"FUJ_{plain}_HI_MASK", hi["mask"], what=hi["name"])
        fields = field_list(r) if r["bits"] else []
        named = [f for f in fields if f[0]]
        if len(fields) <= 1:
            add(prefix + "_MASK", r["mask"], what=base)
        for key, hi, lo in named:
            if hi == lo:
                add(f"{prefix}_{key}", 1 << lo, what=base)
            else:
                add(f"{prefix}_{key}_SHIFT", lo, what=base if lo else "optional")
                add(f"{prefix}_{key}_MASK", ((1 << (hi - lo + 1)) - 1) << lo, what=base)
        if base == "IRQ_STATUS":
            add("FUJ_IRQ_ALL", r["mask"], what=base)
        if r["reset"] is not None and r["reset"] != 0 and r["access"] != "RO" or base == "ID":
            add(f"{prefix}_VALUE" if base == "ID" else f"{prefix}_RESET", r["reset"], what=base)
        if r["range"]:
            lo, hi = r["range"]
            if lo:
                add(f"{prefix}_MIN", lo, what=base)
            if not re.search(r"to [A-Z_]+\b", r["fields"]):
                add(f"{prefix}_MAX", hi, what=base)
        elif r["access"] == "RW" and len(fields) == 1 and r["mask"] != 0xFFFFFFFF:
            add(f"{prefix}_MAX", r["mask"] >> fields[0][2], what=f"{base} field width")
    for macro, (reg, key) in INDEXED_FIELD.items():
        r = rows[reg]
        f = [x for x in field_list(r) if x[0] == key]
        if len(f) != 1:
            raise spec.SpecError(f"{reg} has no field {key}")
        _, hi, lo = f[0]
        for s in range(hi - lo + 1):
            add(macro, 1 << (lo + s), (s,), f"{reg}.{key} bit {s}")

    # {Q, I} words and taps
    if "{Q, I}" not in text or "I in 15:0, Q in 31:16" not in text:
        raise spec.SpecError("complex word format not found")
    add("FUJ_CPLX_I_MASK", 0x0000FFFF)
    add("FUJ_CPLX_Q_SHIFT", 16)
    add("FUJ_CPLX_Q_MASK", 0xFFFF0000)
    add("FUJ_TAP_MASK", rows["XTAP[S][i]"]["mask"], what="XTAP")
    add("FUJ_RES_HI_MASK", next(x for x in regs if x["name"] == "RES_POWER[0].hi")["mask"])

    # outcomes
    for name, (code, counted) in outcomes.items():
        add(f"FUJ_OUTCOME_{name}", code)
    for name, (code, counted) in outcomes.items():
        add("FUJ_OUTCOME_COUNTED", int(counted), (code,), name)
    return exp


# COMPARISON


def check_header(path, regs, outcomes, text):
    problems = []
    try:
        macros = read_header(path)
    except HeaderError as exc:
        return [str(exc)], 0
    try:
        ev = Evaluator(macros)
    except HeaderError as exc:
        return [str(exc)], 0
    exp = expected(regs, outcomes, text)
    checked = 0
    for name, (params, body, line) in macros.items():
        if name not in exp:
            problems.append(f"line {line}: {name} has no counterpart in the specification")
            continue
        for args, value, what in exp[name]:
            if (params is None) != (len(args) == 0):
                problems.append(f"line {line}: {name} takes {params}, the specification needs {len(args)} indices")
                break
            try:
                got = ev.value(name, *args)
            except HeaderError as exc:
                problems.append(f"line {line}: {name}: {exc}")
                break
            checked += 1
            if got & 0xFFFFFFFF != value:
                problems.append(f"line {line}: {name}{list(args) if args else ''} = {got:#x}, "
                                f"specification {value:#x} ({what})")
    for name, rules in exp.items():
        optional = name.endswith(("_MASK", "_RESET", "_MAX")) or all(w == "optional" for _, _, w in rules)
        if name not in macros and not optional:
            problems.append(f"{name} missing from the header")
    return problems, checked


def check_model(regs, cfg):
    """The model's register table against the specification's."""
    import fuj_model as fm
    problems = []
    kinds = {"RW": fm.RW, "RO": fm.RO, "W": fm.WO, "W1C": fm.W1C, "RC": fm.RC}
    tables = {"global": fm.global_regs(cfg), "chain": fm.chain_regs(cfg)}
    seen = {"global": set(), "chain": set()}
    for r in regs:
        m = tables[r["window"]].get(r["off"])
        where = f"{r['window']} {r['off']:#05x} {r['name']}"
        seen[r["window"]].add(r["off"])
        if m is None:
            problems.append(f"{where}: not in the model")
            continue
        kind = "COEF" if r["coef"] else kinds[r["access"]]
        got = dict(kind=m["kind"], mask=m["mask"], reset=m["reset"], fifth=m["fifth"], cfr=m["cfr"],
                   range=None if m["lo"] is None else (m["lo"], m["hi"]))
        want = dict(kind=kind, mask=r["mask"] if not r["coef"] or "EXP" in r["base"] else fm.MASK32,
                    reset=r["reset"] or 0, fifth=r["fifth"], cfr=r["cfr"], range=r["range"])
        if r["base"] == "CTRL":
            want["mask"] = r["mask"] if cfg["fifth_en"] else r["mask"] & ~0xC0
        if r["access"] == "RO":
            got["mask"] = want["mask"]
        for k in want:
            if got[k] != want[k]:
                problems.append(f"{where}: model {k} {got[k]}, specification {want[k]}")
    for w in tables:
        for off in sorted(set(tables[w]) - seen[w]):
            problems.append(f"{w} {off:#05x} {tables[w][off]['name']}: in the model, not in the specification")
    return problems


def main(argv=None):
    ap = argparse.ArgumentParser(description="check the register header and the model's table against "
                                             "the register map of the interface specification")
    ap.add_argument("--spec", required=True)
    ap.add_argument("--header", required=True)
    a = ap.parse_args(argv)
    with open(a.spec) as f:
        text = f.read()
    problems = []
    total = 0
    try:
        cfg = dict(n_chain=8, frame_slots=32, cfr_en=1, fifth_en=1, farrow_en=1)
        regs, outcomes = spec.read_spec(a.spec, cfg)
        p, checked = check_header(a.header, regs, outcomes, text)
        problems += [f"header: {x}" for x in p]
        total += checked
        for cfg in (cfg, dict(n_chain=2, frame_slots=8, cfr_en=0, fifth_en=0, farrow_en=0)):
            regs_b, _ = spec.read_spec(a.spec, cfg)
            problems += [f"model {cfg['n_chain']} chains: {x}" for x in check_model(regs_b, cfg)]
    except spec.SpecError as exc:
        print(f"check_regmap FAIL: register map not understood: {exc}")
        return 2
    for x in problems:
        print("  ", x)
    print(f"check_regmap {'FAIL' if problems else 'PASS'}: {len(regs)} register words in the specification, "
          f"{total} header values compared, {len(problems)} problems")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
