#!/usr/bin/env python3
"""Draws the mutant lines of rtl/frs_*.v with shuf and writes dv/mutants/mutants.tsv."""

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = "dv/mutants/mutants.tsv"
NOTICE = "# deliberate test bugs: run.py applies each row to a copy of the tree, never to the design"
COLUMNS = ["id", "unit", "class", "file", "line", "old", "new", "test"]

FORSTERITE_UNITS = ("regs", "queue", "slots", "derive", "seq", "dma", "intt", "mont", "garner",
                    "recon", "packer", "wrappers")
NTT_UNITS = ("ntt_ctrl", "ntt_setup", "ntt_dma", "ntt_core", "ntt_unload")
KS_UNITS = ("ks_ctrl", "ks_seq", "ks_setup", "ks_dma", "ks_xform", "ks_mac", "ks_bconv")

# every draw stays in this list with its seed and the units it draws from, so a rerun repeats it,
# and a later draw is a new entry with a new seed that only adds rows
# the test column is the draw's first choice and is kept by hand afterwards
DRAWS = [
    ("forsterite-crt mutants 1", 15, 15, FORSTERITE_UNITS),
    ("four-step ntt mutants 1", 15, 15, NTT_UNITS),
    ("key-switching mutants 1", 15, 15, KS_UNITS),
]

UNITS = {
    "frs_regs": "regs", "frs_queue": "queue", "frs_slots": "slots",
    "frs_derive": "derive", "frs_derive_exp": "derive", "frs_derive_feed": "derive",
    "frs_derive_limb": "derive",
    "frs_seq": "seq", "frs_seq_xform": "seq", "frs_seq_recon": "seq",
    "frs_dma_rd": "dma", "frs_dma_wr": "dma",
    "frs_intt": "intt", "frs_intt_agen": "intt", "frs_intt_bf": "intt", "frs_intt_unload": "intt",
    "frs_poly_buf": "intt", "frs_twiddle": "intt",
    "frs_mont_mul": "mont", "frs_mul36": "mont",
    "frs_garner": "garner", "frs_garner_lane": "garner",
    "frs_recon": "recon", "frs_recon_lane": "recon",
    "frs_packer": "packer",
    "frs_fifo": "wrappers", "frs_ram_1r1w": "wrappers", "frs_ram_macro": "wrappers",
    "frs_ntt_regs": "ntt_ctrl", "frs_ntt_queue": "ntt_ctrl", "frs_ntt_seq": "ntt_ctrl",
    "frs_ntt_setup": "ntt_setup", "frs_ntt_setup_check": "ntt_setup",
    "frs_ntt_setup_table": "ntt_setup",
    "frs_ntt_dma_rd": "ntt_dma", "frs_ntt_dma_wr": "ntt_dma",
    "frs_ntt_core": "ntt_core", "frs_ntt_load": "ntt_core", "frs_ntt_xform": "ntt_core",
    "frs_ntt_lane": "ntt_core", "frs_ntt_addsub": "ntt_core", "frs_ntt_buf": "ntt_core",
    "frs_ntt_twiddle": "ntt_unload", "frs_ntt_unload": "ntt_unload",
    "frs_ks_regs": "ks_ctrl", "frs_ks_queue": "ks_ctrl",
    "frs_ks_seq": "ks_seq", "frs_ks_seq_check": "ks_seq", "frs_ks_seq_xwalk": "ks_seq",
    "frs_ks_seq_xgen": "ks_seq", "frs_ks_seq_mgen": "ks_seq", "frs_ks_seq_bgen": "ks_seq",
    "frs_ks_setup": "ks_setup", "frs_ks_setup_fetch": "ks_setup", "frs_ks_setup_store": "ks_setup",
    "frs_ks_setup_prep": "ks_setup", "frs_ks_setup_items": "ks_setup",
    "frs_ks_setup_ring": "ks_setup", "frs_ks_setup_table": "ks_setup",
    "frs_ks_dma_rd": "ks_dma", "frs_ks_dma_rd_port": "ks_dma", "frs_ks_dma_wr": "ks_dma",
    "frs_ks_dma_wr_port": "ks_dma",
    "frs_ks_xform": "ks_xform", "frs_ks_xform_load": "ks_xform", "frs_ks_xform_ctrl": "ks_xform",
    "frs_ks_xform_lane": "ks_xform", "frs_ks_xform_buf": "ks_xform",
    "frs_ks_xform_unload": "ks_xform",
    "frs_ks_mac": "ks_mac", "frs_ks_mac_front": "ks_mac", "frs_ks_mac_lane": "ks_mac",
    "frs_ks_mac_load": "ks_mac",
    "frs_ks_bconv": "ks_bconv", "frs_ks_bconv_fetch": "ks_bconv", "frs_ks_bconv_plan": "ks_bconv",
    "frs_ks_bconv_lane": "ks_bconv", "frs_ks_bconv_reduce": "ks_bconv",
}
TOP_LEVEL = {"frs_top", "frs_ntt_top", "frs_ks_top"}

TEST_LISTS = {
    "regs": "dv/unit/regs/tests.list", "queue": "dv/unit/regs/tests.list",
    "slots": "dv/unit/slots/tests.list", "derive": "dv/unit/derive/tests.list",
    "seq": "dv/unit/seq/tests.list", "dma": "dv/unit/dma/tests.list",
    "intt": "dv/unit/intt/tests.list", "mont": "dv/unit/mont/tests.list",
    "garner": "dv/unit/recon/tests.list", "recon": "dv/unit/recon/tests.list",
    "packer": "dv/unit/recon/tests.list", "wrappers": "dv/unit/wrappers/tests.list",
    "ntt_ctrl": "dv/ntt/top/tests.list",
    "ntt_setup": "dv/ntt/unit/setup/tests.list", "ntt_dma": "dv/ntt/unit/dma/tests.list",
    "ntt_core": "dv/ntt/unit/core/tests.list", "ntt_unload": "dv/ntt/unit/unload/tests.list",
    "ks_ctrl": "dv/ks/unit/regs/tests.list", "ks_seq": "dv/ks/unit/seq/tests.list",
    "ks_setup": "dv/ks/unit/setup/tests.list", "ks_dma": "dv/ks/unit/dma/tests.list",
    "ks_xform": "dv/ks/unit/xform/tests.list", "ks_mac": "dv/ks/unit/mac/tests.list",
    "ks_bconv": "dv/ks/unit/bconv/tests.list",
}

# test of a line: the first rule whose module and line patterns match
TEST_RULES = [
    (r"frs_dma_rd", r"\bstop\b", "dma_rd_stop"),
    (r"frs_dma_rd", r"resp|err|range|word_ok|_lt_|_eq_|high_zero", "dma_rd_errors"),
    (r"frs_dma_rd", r"gate|limit|burst_open", "dma_rd_gate"),
    (r"frs_dma_rd", r"", "dma_rd_basic"),
    (r"frs_dma_wr", r"\bstop\b", "dma_wr_stop"),
    (r"frs_dma_wr", r"resp|err", "dma_wr_errors"),
    (r"frs_dma_wr", r"", "dma_wr_basic"),
    (r"frs_derive", r"fail|err|bad", "derive_fail"),
    (r"frs_derive", r"", "derive_random"),
    (r"frs_seq", r"abort|err|resp|drain", "seq_err"),
    (r"frs_seq", r"misaligned|bad_job|check_ok|admit", "seq_bad"),
    (r"frs_seq", r"cq_full|\bpush\b", "seq_cqfull"),
    (r"frs_seq", r"perf|cycles|bf_sample|bf_total|count_on", "seq_util"),
    (r"frs_seq", r"coef", "seq_coef"),
    (r"frs_seq", r"", "seq_ntt"),
    (r"frs_intt|frs_poly_buf|frs_twiddle", r"flush", "intt_flush"),
    (r"frs_intt|frs_poly_buf|frs_twiddle", r"ul_|unload", "intt_slow_unload"),
    (r"frs_intt|frs_poly_buf|frs_twiddle", r"", "intt_bf8_lmax12"),
    (r"frs_mont_mul|frs_mul36", r"", "mont_a36"),
    (r"frs_garner|frs_recon|frs_packer", r"flush", "recon_flush"),
    (r"frs_garner|frs_recon|frs_packer", r"", "recon_l6"),
    (r"frs_regs|frs_queue", r"irq", "regs_irq"),
    (r"frs_regs|frs_queue", r"slverr", "regs_slverr"),
    (r"frs_regs|frs_queue", r"", "regs_random"),
    (r"frs_slots", r"shadow", "slots_shadow"),
    (r"frs_slots", r"\bgen|generation", "slots_generation_wrap"),
    (r"frs_slots", r"fail", "slots_fail"),
    (r"frs_slots", r"", "slots_random"),
    (r"frs_ram_macro", r"", "wrappers_macro"),
    (r"frs_fifo|frs_ram_1r1w", r"", "wrappers_flop"),
    (r"frs_ntt_(regs|queue)", r"irq", "ntt_irq"),
    (r"frs_ntt_(regs|queue)", r"perf", "ntt_perf"),
    (r"frs_ntt_(regs|queue)", r"abort", "ntt_abort"),
    (r"frs_ntt_(regs|queue)", r"desc|job_", "ntt_random_1"),
    (r"frs_ntt_(regs|queue)", r"\bcq_|cpl|pop", "ntt_cpl_queue_full"),
    (r"frs_ntt_(regs|queue)", r"\bjq_|submit|full|level", "ntt_job_queue_full"),
    (r"frs_ntt_(regs|queue)", r"", "ntt_registers"),
    (r"frs_ntt_seq", r"abort|\bstop\b", "ntt_abort"),
    (r"frs_ntt_seq", r"rd_err|wr_err|resp|chan|BUS", "ntt_bus_error"),
    (r"frs_ntt_seq", r"setup|param|check|PARAM", "ntt_param_checks"),
    (r"frs_ntt_seq", r"bad|past_top|overlap|below_end|end_|format|size|_lt_|_eq_|VAL_", "ntt_bad_jobs"),
    (r"frs_ntt_seq", r"\bcq_", "ntt_cpl_queue_full"),
    (r"frs_ntt_seq", r"cycles|CYC", "ntt_perf"),
    (r"frs_ntt_seq", r"in_place", "ntt_in_place"),
    (r"frs_ntt_seq", r"", "ntt_random_1"),
    (r"frs_ntt_setup", r"\bstop\b|drain", "setup_stop_n12"),
    (r"frs_ntt_setup", r"order|minus_one", "setup_composite_n10"),
    (r"frs_ntt_setup", r"fail|chk|check|CHK", "setup_fail_n12_l9"),
    (r"frs_ntt_setup", r"wave|beat", "setup_good_n10_l64"),
    (r"frs_ntt_setup", r"", "setup_good_n13_l17"),
    (r"frs_ntt_dma_rd", r"\bstop\b", "ntt_dma_rd_stop"),
    (r"frs_ntt_dma_rd", r"resp|err|range|bad|word_ok|_lt_|_eq_|high_zero", "ntt_dma_rd_errors"),
    (r"frs_ntt_dma_rd", r"inflight|LIMIT", "ntt_dma_rd_window"),
    (r"frs_ntt_dma_rd", r"", "ntt_dma_rd_basic"),
    (r"frs_ntt_dma_wr", r"\bstop\b", "ntt_dma_wr_stop"),
    (r"frs_ntt_dma_wr", r"resp|err", "ntt_dma_wr_errors"),
    (r"frs_ntt_dma_wr", r"outstanding|LIMIT", "ntt_dma_wr_window"),
    (r"frs_ntt_dma_wr", r"", "ntt_dma_wr_basic"),
    (r"frs_ntt_(core|load|xform|lane|addsub|buf)", r"\bstop\b", "core_stop_l12"),
    (r"frs_ntt_(core|load|xform|buf)", r"\bul_|\bout_|\bwr_", "core_slow_write"),
    (r"frs_ntt_(core|load|xform|buf)", r"\bld_|load|queue|\bbat_", "core_slow_read"),
    (r"frs_ntt_(core|load|xform|lane|addsub|buf)", r"", "core_l13_w16"),
    (r"frs_ntt_(twiddle|unload)", r"\bh\b|h_hi|half|split", "ntt_unload_l4"),
    (r"frs_ntt_(twiddle|unload)", r"", "ntt_unload_l16"),
    (r"frs_ks_(regs|queue)", r"", "regs_default"),
    (r"frs_ks_seq", r"abort|err|\bstop\b|resp|fail|early", "seq_early_events"),
    (r"frs_ks_seq", r"bad|end_|overlap|align|range|check", "seq_default_bad"),
    (r"frs_ks_seq", r"", "seq_default_mix"),
    (r"frs_ks_setup", r"\bstop\b|live|drain", "ks_setup_stop"),
    (r"frs_ks_setup", r"fail|chk|check|CHK|bad|distinct", "ks_setup_fail"),
    (r"frs_ks_setup_table", r"", "ks_setup_tables"),
    (r"frs_ks_setup", r"", "ks_setup_good"),
    (r"frs_ks_dma_rd", r"\bstop\b", "ks_dma_rd_stop"),
    (r"frs_ks_dma_rd", r"resp|err|range|bad|_lt_|_eq_", "ks_dma_rd_range"),
    (r"frs_ks_dma_rd", r"wm|water|count", "ks_dma_rd_watermark"),
    (r"frs_ks_dma_rd", r"", "ks_dma_rd_basic"),
    (r"frs_ks_dma_wr", r"\bstop\b", "ks_dma_wr_stop"),
    (r"frs_ks_dma_wr", r"resp|err", "ks_dma_wr_errors"),
    (r"frs_ks_dma_wr", r"", "ks_dma_wr_basic"),
    (r"frs_ks_xform", r"\bstop\b", "xf_stop_l12"),
    (r"frs_ks_xform", r"\bul_|unload", "xf_slow_unload"),
    (r"frs_ks_xform", r"", "xf_l12_bf8"),
    (r"frs_ks_mac", r"\bstop\b", "ks_mac_stop_default"),
    (r"frs_ks_mac", r"comb|part", "ks_mac_step4_default"),
    (r"frs_ks_mac", r"", "ks_mac_step2_default"),
    (r"frs_ks_bconv", r"\bstop\b", "ks_bconv_stop_default"),
    (r"frs_ks_bconv", r"skip", "ks_bconv_skips_default"),
    (r"frs_ks_bconv", r"", "ks_bconv_sweep_default"),
]

# control: the assigned name, the names tested by an if, or the selector of a case item's case
# has one of these words between underscores
CONTROL_WORDS = {
    "state", "fsm", "valid", "ready", "busy", "start", "done", "count", "cnt", "ptr", "pointer",
    "flag", "full", "empty", "last", "idle", "run", "go", "stall", "stop", "flush", "en", "enable",
    "req", "ack", "take", "fire", "push", "pop", "level", "inflight", "pending", "err", "error",
    "irq", "phase", "wait", "hold", "active", "open", "gate", "gated", "free", "rst", "reset",
    "abort", "release", "admit", "left", "bad", "ok", "hit", "keep", "cont", "end", "first",
    "stage", "step",
}

OPERATORS = ["eq", "order", "logic", "arith", "const", "invert", "swap", "drop", "index", "next"]

TOKEN = re.compile(r"""
    (?P<ws>\s+)
  | (?P<num>(\d[\d_]*)?\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+|\d[\d_]*)
  | (?P<macro>`\w+)
  | (?P<ident>[A-Za-z_$][\w$]*)
  | (?P<op>===|!==|<<<|>>>|==|!=|<=|>=|&&|\|\||<<|>>|\+:|-:|~&|~\||~\^|\^~|\*\*|[-+*/%<>!~&|^?:=()\[\]{},;#@.'])
""", re.X)
KEYWORDS = {"if", "else", "begin", "end", "case", "casez", "endcase", "default", "assign",
            "always", "for", "posedge", "negedge", "or"}
PRECEDENCE = {"||": 1, "&&": 2, "|": 3, "^": 4, "~^": 4, "^~": 4, "&": 5}
OPERAND_END = {"ident", "macro", "num"}


def tokenize(text):
    tokens = []
    pos = 0
    while pos < len(text):
        match = TOKEN.match(text, pos)
        if not match:
            return None
        if match.lastgroup != "ws":
            tokens.append((match.lastgroup, match.group(), match.start(), match.end()))
        pos = match.end()
    return tokens


def strip_comments(lines):
    code = []
    in_block = False
    for line in lines:
        out = ""
        pos = 0
        while pos < len(line):
            if in_block:
                end = line.find("*/", pos)
                if end < 0:
                    pos = len(line)
                else:
                    in_block = False
                    pos = end + 2
            elif line.startswith("/*", pos):
                in_block = True
                pos += 2
            elif line.startswith("//", pos):
                break
            else:
                out += line[pos]
                pos += 1
        code.append(out.rstrip())
    return code


def match_close(tokens, index):
    pairs = {"(": ")", "[": "]", "{": "}"}
    depth = 0
    for k in range(index, len(tokens)):
        text = tokens[k][1]
        if text in pairs:
            depth += 1
        elif text in pairs.values():
            depth -= 1
            if depth == 0:
                return k
    return None


def assignment(tokens, start):
    """Index range of the right-hand side of an assignment starting at tokens[start]."""
    k = start
    if k < len(tokens) and tokens[k][1] == "assign":
        k += 1
    if k < len(tokens) and tokens[k][1] == "wire":
        k += 1
        while k < len(tokens) and tokens[k][1] in ("signed",):
            k += 1
        if k < len(tokens) and tokens[k][1] == "[":
            k = match_close(tokens, k)
            if k is None:
                return None
            k += 1
    if k < len(tokens) and tokens[k][1] == "{":
        k = match_close(tokens, k)
        if k is None:
            return None
        k += 1
    elif k < len(tokens) and tokens[k][0] == "ident" and tokens[k][1] not in KEYWORDS:
        k += 1
        while k < len(tokens) and tokens[k][1] == "[":
            k = match_close(tokens, k)
            if k is None:
                return None
            k += 1
    else:
        return None
    if k >= len(tokens) or tokens[k][1] not in ("=", "<="):
        return None
    if tokens[-1][1] != ";":
        return None
    return (k + 1, len(tokens) - 1)


def classify(code, tokens, case_selector):
    """Kind of statement line, its mutable token ranges and the names that set its class."""
    if not tokens:
        return None
    first = tokens[0][1]
    words = [t[1] for t in tokens]
    if first in ("if", "end", "else"):
        k = 0
        while k < len(tokens) and tokens[k][1] in ("end", "else"):
            k += 1
        if k >= len(tokens) or tokens[k][1] != "if" or k + 1 >= len(tokens) or tokens[k + 1][1] != "(":
            return None
        close = match_close(tokens, k + 1)
        if close is None:
            return None
        rest = tokens[close + 1:]
        spans = [(k + 2, close)]
        if rest and rest[0][1] == "begin":
            if len(rest) > 1:
                return None
        elif rest:
            rhs = assignment(tokens, close + 1)
            if rhs is None:
                return None
            spans.append(rhs)
        names = [t[1] for t in tokens[k + 2:close] if t[0] == "ident"]
        return "cond", spans, names
    if first in ("wire", "assign") or (tokens[0][0] == "ident" and first not in KEYWORDS) or first == "{":
        if first == "wire" and "=" not in words:
            return None
        if tokens[0][0] == "ident" and first not in ("wire", "assign"):
            colon = next((k for k, t in enumerate(tokens) if t[1] == ":"), None)
            if colon is not None and "=" not in words[:colon] and "<=" not in words[:colon] \
                    and "[" not in words[:colon]:
                return case_item(tokens, colon, case_selector)
        rhs = assignment(tokens, 0)
        if rhs is None:
            return None
        lhs_end = rhs[0] - 1
        lhs = [t[1] for t in tokens[:lhs_end] if t[0] == "ident" and t[1] not in ("wire", "assign", "signed")]
        return "assign", [rhs], lhs[:1] if first != "{" else lhs
    if tokens[0][0] in ("num", "macro") or first == "default":
        colon = next((k for k, t in enumerate(tokens) if t[1] == ":"), None)
        if colon is None:
            return None
        return case_item(tokens, colon, case_selector)
    return None


def case_item(tokens, colon, case_selector):
    rest = tokens[colon + 1:]
    spans = []
    if tokens[0][1] != "default":
        spans.append((0, colon))
    if not rest or (rest[0][1] == "begin" and len(rest) == 1):
        if not spans:
            return None
        return "case", spans, case_selector
    rhs = assignment(tokens, colon + 1)
    if rhs is None:
        return None
    spans.append(rhs)
    lhs = [t[1] for t in tokens[colon + 1:rhs[0]] if t[0] == "ident"]
    return "case", spans, lhs[:1] + case_selector


def is_control(names):
    for name in names:
        parts = name.lower().split("_")
        if any(p in CONTROL_WORDS or p.endswith(("valid", "ready")) for p in parts):
            return True
    return False


def candidates(path, rel):
    with open(path) as handle:
        lines = handle.read().split("\n")
    code = strip_comments(lines)
    found = []
    depth = 0
    open_statement = False
    case_selector = []
    for number, text in enumerate(code, 1):
        stripped = text.strip()
        clean = depth == 0 and not open_statement
        tokens = tokenize(stripped) if stripped else []
        if tokens is None:
            tokens = []
            clean = False
        for t in tokens:
            if t[1] in "([{":
                depth += 1
            elif t[1] in ")]}":
                depth -= 1
        if tokens and tokens[0][1] in ("case", "casez") and len(tokens) > 1:
            case_selector = [t[1] for t in tokens if t[0] == "ident" and t[1] not in KEYWORDS]
        ends = re.search(r"(;|\bbegin(\s*:\s*\w+)?|\bend\w*|\belse|\)|:)$", stripped)
        balanced = depth == 0
        next_open = balanced and bool(stripped) and not ends and not stripped.startswith("`")
        generate_block = "begin" in [t[1] for t in tokens] and re.search(r"begin\s*:", stripped)
        if clean and balanced and tokens and not stripped.startswith("`") and not next_open \
                and not generate_block:
            kind = classify(stripped, tokens, case_selector)
            if kind:
                found.append({"file": rel, "line": number, "text": lines[number - 1],
                              "code": stripped, "tokens": tokens, "kind": kind[0],
                              "spans": kind[1], "names": kind[2]})
        if depth == 0:
            open_statement = next_open if not open_statement else not stripped.endswith(";")
        else:
            open_statement = False
    return found


def contexts(tokens):
    """Per token: inside an index bracket, inside a replication (its count or its value)."""
    bracket = [False] * len(tokens)
    count = [False] * len(tokens)
    stack = []
    for k, (kind, text, _, _) in enumerate(tokens):
        bracket[k] = any(s == "[" for s, _ in stack)
        if text in "([{":
            stack.append((text, k))
            if text == "{" and k > 0 and (tokens[k - 1][0] in OPERAND_END or tokens[k - 1][1] == ")"):
                outer = next((i for s, i in reversed(stack[:-1]) if s == "{"), None)
                close = match_close(tokens, k)
                if outer is not None and close is not None:
                    for i in range(outer + 1, close):
                        count[i] = True
        elif text in ")]}" and stack:
            stack.pop()
    return bracket, count


def binary(tokens, k):
    if k == 0:
        return False
    prev = tokens[k - 1]
    return prev[0] in OPERAND_END or prev[1] in (")", "]", "}")


def bump(number):
    match = re.fullmatch(r"(\d*)\s*'([sS]?)([bBoOdDhH])\s*([0-9a-fA-F_]+)", number)
    if not match:
        if re.fullmatch(r"\d[\d_]*", number):
            return str(int(number.replace("_", "")) + 1)
        return None
    width, sign, base, digits = match.groups()
    radix = {"b": 2, "o": 8, "d": 10, "h": 16}[base.lower()]
    value = int(digits.replace("_", ""), radix) + 1
    if width:
        value %= 1 << int(width)
    if radix == 2:
        body = format(value, "b").zfill(int(width) if width else 1)
    elif radix == 16:
        body = format(value, "x").zfill(len(digits.replace("_", "")))
    elif radix == 8:
        body = format(value, "o")
    else:
        body = str(value)
    return f"{width}'{sign}{base}{body}"


def operand_end(tokens, k, stop):
    """Index after the primary operand that starts at tokens[k], or None."""
    while k < stop and tokens[k][1] in ("!", "~", "-", "&", "|", "^"):
        k += 1
    if k >= stop:
        return None
    if tokens[k][1] in ("(", "{"):
        close = match_close(tokens, k)
        return None if close is None or close >= stop else close + 1
    if tokens[k][0] not in OPERAND_END:
        return None
    k += 1
    while k < stop and tokens[k][1] == "[":
        close = match_close(tokens, k)
        if close is None or close >= stop:
            return None
        k = close + 1
    return k


def mutations(row, file_text):
    """Every (operator, old span, new text) of a candidate line, per operator."""
    tokens = row["tokens"]
    code = row["code"]
    bracket, count = contexts(tokens)
    sites = {op: [] for op in OPERATORS}
    swaps = {"==": "!=", "!=": "==", "===": "!==", "!==": "===",
             "<": "<=", "<=": "<", ">": ">=", ">=": ">", "&&": "||", "||": "&&", "+": "-", "-": "+"}
    for start, stop in row["spans"]:
        for k in range(start, stop):
            kind, text, begin, end = tokens[k]
            if text in ("==", "!=", "===", "!=="):
                sites["eq"].append((begin, end, swaps[text]))
            elif text in ("<", "<=", ">", ">="):
                sites["order"].append((begin, end, swaps[text]))
            elif text in ("&&", "||"):
                sites["logic"].append((begin, end, swaps[text]))
            elif text in ("+", "-") and binary(tokens, k) and not bracket[k] and not count[k]:
                sites["arith"].append((begin, end, swaps[text]))
            elif kind == "num" and not bracket[k] and not count[k]:
                new = bump(text)
                if new:
                    sites["const"].append((begin, end, new))
            elif kind == "ident" and text.endswith("_next"):
                reg = text[:-5] + "_reg"
                if re.search(r"\b" + reg + r"\b", file_text):
                    sites["next"].append((begin, end, reg))
            if text in ("&&", "||", "&", "|") and binary(tokens, k):
                after = operand_end(tokens, k + 1, stop)
                if after is not None:
                    follow = tokens[after][1] if after < stop else ";"
                    lower = PRECEDENCE.get(follow, 99) <= PRECEDENCE[text]
                    if follow in (")", "}", ",", ";", "?", ":") or lower:
                        cut_end = tokens[after - 1][3]
                        sites["drop"].append((tokens[k - 1][3], cut_end, ""))
            if text == "[" and k + 2 < stop and tokens[k + 1][0] == "num" \
                    and tokens[k + 2][1] == "]" and re.fullmatch(r"\d+", tokens[k + 1][1]):
                value = int(tokens[k + 1][1])
                new = str(value - 1 if value > 0 else 1)
                sites["index"].append((tokens[k + 1][2], tokens[k + 1][3], new))
            if text == "?":
                swap = ternary(tokens, k, start, stop, code)
                if swap:
                    sites["swap"].append(swap)
    if row["kind"] == "cond":
        start, stop = row["spans"][0]
        inner = code[tokens[start][2]:tokens[stop - 1][3]]
        if stop - start == 2 and tokens[start][1] == "!":
            inverted = tokens[start + 1][1]
        else:
            inverted = f"!({inner})"
        sites["invert"].append((tokens[start][2], tokens[stop - 1][3], inverted))
    return sites


def ternary(tokens, k, start, stop, code):
    depth = 0
    nested = 0
    colon = None
    end = stop
    for i in range(k + 1, stop):
        text = tokens[i][1]
        if text in "([{":
            depth += 1
        elif text in ")]}":
            if depth == 0:
                end = i
                break
            depth -= 1
        elif depth == 0 and text == "?":
            nested += 1
        elif depth == 0 and text == ":":
            if nested:
                nested -= 1
            elif colon is None:
                colon = i
        elif depth == 0 and text in (",", ";"):
            end = i
            break
    if colon is None or colon + 1 >= end:
        return None
    then_text = code[tokens[k + 1][2]:tokens[colon - 1][3]]
    else_text = code[tokens[colon + 1][2]:tokens[end - 1][3]]
    return (tokens[k + 1][2], tokens[end - 1][3], f"{else_text} : {then_text}")


def digest(*parts):
    return int(hashlib.sha256("|".join(str(p) for p in parts).encode()).hexdigest(), 16)


def pick(row, seed, file_text):
    sites = mutations(row, file_text)
    usable = [op for op in OPERATORS if sites[op]]
    if not usable:
        return None
    value = digest(seed, row["file"], row["line"], row["code"])
    op = usable[value % len(usable)]
    begin, end, new = sites[op][(value // len(usable)) % len(sites[op])]
    code = row["code"]
    mutated = code[:begin] + new + code[end:]
    stripped = row["text"].strip()
    return op, stripped.replace(code, mutated, 1) if code in stripped else None


def random_source(seed, size=1 << 20):
    handle = tempfile.NamedTemporaryFile(prefix="mutants-", delete=False)
    counter = 0
    written = 0
    while written < size:
        block = hashlib.sha256(f"{seed}:{counter}".encode()).digest()
        handle.write(block)
        written += len(block)
        counter += 1
    handle.close()
    return handle.name


def shuffle(keys, seed):
    source = random_source(seed)
    try:
        result = subprocess.run(["shuf", "--random-source=" + source], input="\n".join(keys) + "\n",
                                capture_output=True, text=True, check=True)
    finally:
        os.unlink(source)
    return result.stdout.split()


def choose_test(module, text):
    for module_pattern, line_pattern, test in TEST_RULES:
        if re.match(module_pattern, module) and re.search(line_pattern, text):
            return test
    raise ValueError(f"no test rule for {module}")


def list_tests(root, rel):
    names = set()
    with open(os.path.join(root, rel)) as handle:
        for line in handle:
            fields = line.split("#", 1)[0].split()
            if fields:
                names.add(fields[0])
    return names


def pool(root, units):
    rows = []
    rtl = os.path.join(root, "rtl")
    for name in sorted(os.listdir(rtl)):
        module, ext = os.path.splitext(name)
        if not (name.startswith("frs_") and ext == ".v") or module in TOP_LEVEL:
            continue
        if module not in UNITS:
            raise ValueError(f"rtl/{name} belongs to no unit: add it to UNITS")
        if UNITS[module] in units:
            rows += candidates(os.path.join(rtl, name), f"rtl/{name}")
    return rows


def draw(root, seed, control_rows, data_rows, units, taken, first_id):
    lines = pool(root, units)
    by_key = {f"{r['file']}:{r['line']}": r for r in lines}
    pool_digest = hashlib.sha256("\n".join(f"{k}\t{by_key[k]['code']}" for k in sorted(by_key))
                                 .encode()).hexdigest()[:16]
    want = {"control": control_rows, "datapath": data_rows}
    texts = {}
    drawn = []
    for key in shuffle(sorted(by_key), seed):
        if not any(want.values()):
            break
        row = by_key[key]
        if (row["file"], row["text"].strip()) in taken:
            continue
        cls = "control" if is_control(row["names"]) else "datapath"
        if not want[cls]:
            continue
        if row["file"] not in texts:
            with open(os.path.join(root, row["file"])) as handle:
                texts[row["file"]] = handle.read()
        picked = pick(row, seed, texts[row["file"]])
        if not picked or not picked[1]:
            continue
        want[cls] -= 1
        taken.add((row["file"], row["text"].strip()))
        module = os.path.splitext(os.path.basename(row["file"]))[0]
        unit = UNITS[module]
        test = choose_test(module, row["code"])
        if test not in list_tests(root, TEST_LISTS[unit]):
            raise ValueError(f"{test} is not in {TEST_LISTS[unit]}")
        drawn.append({"id": f"m{first_id + len(drawn):02d}", "unit": unit, "class": cls,
                      "file": row["file"], "line": str(row["line"]), "old": row["text"].strip(),
                      "new": picked[1], "test": test})
    if any(want.values()):
        raise ValueError(f"pool too small for draw '{seed}'")
    return drawn, len(lines), pool_digest


def read_table(path):
    notes, rows = [], []
    if not os.path.exists(path):
        return notes, rows
    with open(path) as handle:
        for line in handle.read().splitlines():
            if line.startswith("#"):
                notes.append(line)
            elif line and line.split("\t")[0] != "id":
                rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return notes, rows


def write_table(path, notes, rows):
    with open(path, "w") as handle:
        handle.write("\n".join(notes) + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            for key in COLUMNS:
                if "\t" in row[key] or "\n" in row[key]:
                    raise ValueError(f"{row['id']}: {key} holds a tab")
            handle.write("\t".join(row[key] for key in COLUMNS) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--check", action="store_true", help="redraw and compare, write nothing")
    parser.add_argument("--rtl-root", default=ROOT, help="tree whose rtl/ is drawn from")
    parser.add_argument("--draw", type=int, action="append",
                        help="repeat only this draw (1 upwards), for a tree that holds only it")
    args = parser.parse_args()

    path = os.path.join(ROOT, TABLE)
    notes, rows = read_table(path)
    done = {int(m.group(1)) for m in (re.match(r"# draw (\d+):", n) for n in notes) if m}
    differences = 0
    added = []
    first = 1
    for number, (seed, control_rows, data_rows, units) in enumerate(DRAWS, 1):
        if args.draw and number not in args.draw:
            first += control_rows + data_rows
            continue
        earlier = {(r["file"], r["old"]) for r in rows + added if int(r["id"][1:]) < first}
        first += control_rows + data_rows
        try:
            drawn, size, pool_digest = draw(args.rtl_root, seed, control_rows, data_rows, units,
                                            earlier, first - control_rows - data_rows)
        except ValueError as error:
            if number not in done and not args.check:
                raise
            differences += 1
            print(f"draw {number}: cannot be drawn from this tree ({error})")
            continue
        note = (f"# draw {number}: seed '{seed}', {control_rows} control and {data_rows} datapath "
                f"rows from {size} candidate lines, pool {pool_digest}")
        if number not in done:
            notes.append(note)
            added += drawn
        elif note not in notes:
            differences += 1
            print(f"draw {number}: rtl is not the tree it was drawn from (pool now {pool_digest})")
        else:
            kept = {r["id"]: r for r in rows}
            for row in drawn:
                old = kept.get(row["id"])
                if old is None:
                    print(f"{row['id']}: not in the table (removed after a run)")
                elif any(old[k] != row[k] for k in COLUMNS if k != "test"):
                    differences += 1
                    print(f"{row['id']}: redraw gives {row['file']}:{row['line']} '{row['new']}'")
    if args.check:
        print("table reproduced" if not differences and not added else "table not reproduced")
        return 1 if differences or added else 0
    if differences:
        print(f"{differences} difference(s): the table stands as drawn, rows are never redrawn")
    if added:
        if not notes or notes[0] != NOTICE:
            notes.insert(0, NOTICE)
        write_table(path, notes, rows + added)
        print(f"added {len(added)} row(s) to {TABLE}")
    elif not differences:
        print("table reproduced, nothing to add")
    return 0


if __name__ == "__main__":
    sys.exit(main())
