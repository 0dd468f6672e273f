#!/usr/bin/env python3
"""Draw RTL lines for mutation testing and append their faults to table.csv."""

import argparse
import csv
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "table.csv"
FILELIST = "rtl/cbt_top.f"
DEFAULT_SEED = "chubut-rs mutants 1"

HEADER = [
    "# Deliberate test bugs: every row is a one-line fault planted in a copy of rtl/ "
    "by dv/mutants/run.py, never in the product.",
    "# Rows are added by dv/mutants/draw.py and only ever appended. A row leaves only "
    "when its mutant does not build or its line is gone.",
]
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "status"]

# Units, each a group of files in the shipped build
UNITS = {
    "regs": ["cbt_regs.sv", "cbt_profile_compile.sv", "cbt_irq.sv", "cbt_stats.sv"],
    "encoder": ["cbt_encoder.sv"],
    "ingest": ["cbt_ingest.sv", "cbt_deinterleave.sv"],
    "word_entry": ["cbt_word_entry.sv", "cbt_retention.sv"],
    "kes": ["cbt_syndrome.sv", "cbt_kes.sv", "cbt_kes_pe.sv"],
    "correct": ["cbt_chien.sv", "cbt_correct.sv", "cbt_correct_decide.sv", "cbt_hard_buf.sv"],
    "rob": ["cbt_rob.sv", "cbt_out_dma.sv", "cbt_dma_pack.sv", "cbt_seq_window.sv"],
    "primitives": ["cbt_gf_pkg.sv", "cbt_gf_mul.sv", "cbt_gf_inv.sv", "cbt_ram_sp.sv",
                   "cbt_ram_1r1w.sv", "cbt_fifo.sv", "cbt_reg_slice.sv", "cbt_reset_sync.sv"],
    "combine": ["cbt_combine.sv", "cbt_combine_read.sv"],
    "flush": ["cbt_flush.sv"],
    "sched": ["cbt_esc_sched.sv"],
    "soft": ["cbt_soft_pkg.sv", "cbt_rel_frontend.sv", "cbt_rel_sort.sv", "cbt_mult_limit.sv",
             "cbt_mult_queue.sv", "cbt_mult_assign.sv", "cbt_reencode_pkg.sv", "cbt_reencode_chain.sv",
             "cbt_reencode.sv", "cbt_interp_pkg.sv", "cbt_interp_weight.sv", "cbt_interp.sv",
             "cbt_factor_pkg.sv", "cbt_factor_roots.sv", "cbt_factor.sv", "cbt_rebuild.sv",
             "cbt_select.sv", "cbt_soft_engine_pkg.sv", "cbt_soft_engine.sv", "cbt_soft_table.sv",
             "cbt_soft_rows.sv", "cbt_soft_feed.sv", "cbt_soft_chunks.sv"],
    "extrinsic": ["cbt_extrinsic.sv", "cbt_ext_pack.sv", "cbt_ext_queue.sv", "cbt_soft_release.sv"],
    "tp": ["cbt_tp_pkg.sv", "cbt_tp_load.sv", "cbt_tp_delta.sv", "cbt_tp_patterns.sv",
           "cbt_tp_collect.sv", "cbt_tp_release.sv", "cbt_tp.sv"],
}
# The soft engine's own file was left out of the draws taken while it was
# being split into smaller modules, and stays out so that a draw repeats.
NOT_DRAWN = {"cbt_pkg.sv", "cbt_top.sv", "cbt_soft_engine.sv"}

# First guess of the catching test. Each row is reviewed before the table is
# committed, and a unit without a suite yet gets "none".
DEFAULT_TEST = {
    "cbt_regs.sv": "regs::test_read_write",
    "cbt_profile_compile.sv": "regs::test_compile_results",
    "cbt_irq.sv": "regs::test_irq_status",
    "cbt_stats.sv": "regs::test_statistics",
    "cbt_encoder.sv": "encoder::test_codewords_all_profiles",
    "cbt_ingest.sv": "ingest::test_random_mix",
    "cbt_deinterleave.sv": "ingest::test_random_mix",
    "cbt_combine.sv": "ingest::test_random_mix",
    "cbt_kes.sv": "kes::test_correctable",
    "cbt_kes_pe.sv": "kes::test_correctable",
    "cbt_chien.sv": "correct::test_decode_profiles",
    "cbt_correct.sv": "correct::test_decode_profiles",
    "cbt_hard_buf.sv": "correct::test_decode_profiles",
    "cbt_rob.sv": "rob::test_random_out_of_order",
    "cbt_out_dma.sv": "rob::test_random_out_of_order",
    "cbt_dma_pack.sv": "rob::test_random_out_of_order",
    "cbt_seq_window.sv": "rob::test_random_out_of_order",
    "cbt_gf_pkg.sv": "gf::test_mul_random",
    "cbt_gf_mul.sv": "gf::test_mul_random",
    "cbt_gf_inv.sv": "gf::test_inverter_all",
    "cbt_ram_sp.sv": "ram::test_sp_random",
    "cbt_ram_1r1w.sv": "ram::test_1r1w_random",
    "cbt_fifo.sv": "fifo::test_fifo",
    "cbt_reg_slice.sv": "fifo::test_reg_slice",
    "cbt_reset_sync.sv": "fifo::test_reset_sync",
    "cbt_combine.sv": "combine::test_random_copies",
    "cbt_combine_read.sv": "combine::test_random_copies",
    "cbt_flush.sv": "top_flush::test_flush_nothing_in_flight",
    "cbt_esc_sched.sv": "sched::test_random_mixed",
    "cbt_soft_pkg.sv": "softfe::test_random_short_words",
    "cbt_rel_frontend.sv": "softfe::test_random_short_words",
    "cbt_rel_sort.sv": "softfe::test_random_short_words",
    "cbt_mult_limit.sv": "softfe::test_random_short_words",
    "cbt_mult_queue.sv": "softfe::test_random_short_words",
    "cbt_mult_assign.sv": "softfe::test_random_short_words",
    "cbt_reencode_pkg.sv": "reenc::test_random_short_words",
    "cbt_reencode_chain.sv": "reenc::test_random_short_words",
    "cbt_reencode.sv": "reenc::test_random_short_words",
    "cbt_interp_pkg.sv": "interp::test_random_short",
    "cbt_interp_weight.sv": "interp::test_random_short",
    "cbt_interp.sv": "interp::test_random_short",
    "cbt_factor_pkg.sv": "factor::test_model_short_words",
    "cbt_factor_roots.sv": "factor::test_model_short_words",
    "cbt_factor.sv": "factor::test_model_short_words",
    "cbt_rebuild.sv": "factor::test_select_random_short",
    "cbt_select.sv": "factor::test_select_random_short",
    "cbt_extrinsic.sv": "ext::test_random",
    "cbt_ext_pack.sv": "rob_ext::test_ext_random",
    "cbt_ext_queue.sv": "rob_ext::test_ext_random",
    "cbt_soft_release.sv": "engine::test_ext_cases",
    "cbt_tp_load.sv": "tp_front::test_random_codes",
    "cbt_tp_delta.sv": "tp_front::test_random_codes",
    "cbt_tp_patterns.sv": "tp_core::test_codes",
    "cbt_tp_collect.sv": "tp_core::test_codes",
    "cbt_tp_release.sv": "tp_release::test_ok_extrinsic",
    "cbt_tp.sv": "tp::test_codes",
}

# A line is control when it is a branch condition, drives a one-bit or
# enumerated signal, or drives a name with one of these words in it
CONTROL_WORDS = {
    "valid", "ready", "en", "enable", "state", "count", "counter", "cnt", "ptr", "step",
    "phase", "credit", "credits", "settle", "ticket", "beat", "left", "bursts", "fire",
    "accept", "push", "pop", "load", "issue", "sel", "select", "done", "busy", "idle",
    "pending", "halt", "halted", "hold", "stall", "free", "start", "flush", "irq", "rewind",
    "restart", "commit", "wrap", "swap", "grant", "req", "ack", "match", "window",
}

IDENT = r"[A-Za-z_]\w*"
LHS = re.compile(rf"^(\s*(?:assign\s+)?)({IDENT}(?:\s*\[[^\]]*\])*(?:\.{IDENT}(?:\[[^\]]*\])*)*)"
                 r"\s*(<=|=|\^=|\|=|&=|\+=|-=)(?!=)\s*")
CASE_LABEL = re.compile(rf"^\s*(?:{IDENT}|\d+'[bdh][0-9a-fA-F_]+|'[01])(?:\s*,\s*{IDENT})*\s*:(?!\s*begin\b)\s*")
RESET_TEST = re.compile(r"^\s*!\s*rst\w*_n\s*$")
BLOCK_ONLY = re.compile(r"^\s*(end|begin|else|end\s+else|end\s+else\s+begin|endcase|"
                        r"default\s*:\s*begin|{IDENT}\s*:\s*begin|end\s*:\s*\w+|"
                        r"begin\s*:\s*\w+)\s*$".replace("{IDENT}", IDENT))
SKIPPED_START = re.compile(r"^\s*(for|foreach|while|repeat|(unique\s+|priority\s+)?case[zx]?|"
                           r"endcase|return\s*;|localparam|parameter|typedef|genvar|logic|wire|"
                           r"bit|int|integer|byte|input|output|inout|function|endfunction|"
                           r"automatic|static|`)\b")


# Source scanning

def strip_comment(line):
    position = line.find("//")
    return line if position < 0 else line[:position]


def parens_span(text, open_at):
    depth = 0
    for position in range(open_at, len(text)):
        if text[position] == "(":
            depth += 1
        elif text[position] == ")":
            depth -= 1
            if depth == 0:
                return open_at + 1, position
    return open_at + 1, len(text.rstrip())


def behavioural_lines(path):
    """Yield (number, text, region, target) for code lines inside always blocks,
    functions and continuous assignments."""
    lines = path.read_text().splitlines()
    in_block = False
    block_depth = 0
    block_started = False
    in_function = False
    in_assign = False
    in_comment = False
    open_statement = False
    target = ""
    for number, line in enumerate(lines, start=1):
        code = line
        if in_comment:
            if "*/" not in code:
                continue
            code = " " * (code.index("*/") + 2) + code[code.index("*/") + 2:]
            in_comment = False
        code = re.sub(r"/\*.*?\*/", lambda match: " " * len(match.group(0)), code)
        if "/*" in code:
            code = code[:code.index("/*")]
            in_comment = True
        code = strip_comment(code)
        stripped = code.strip()
        if not stripped:
            continue

        starts_block = re.match(r"^\s*always(_ff|_comb|_latch)?\b", code)
        if starts_block:
            in_block, block_depth, block_started = True, 0, False
        if re.match(r"^\s*function\b", code):
            in_function = True
        starts_assign = re.match(r"^\s*assign\b", code)
        if starts_assign:
            in_assign = True

        behavioural = (in_block or in_function or in_assign) and not starts_block
        if behavioural:
            region = statement_region(code, open_statement)
            if region is not None:
                start, stop, name = region
                if name is not None:
                    target = name
                yield number, line, (start, stop), ("" if name == "" else target)
            # Only an assignment left without its semicolon runs on
            statement = region is not None and region[2] != ""
            open_statement = statement and not stripped.endswith(";")

        if in_block:
            block_depth += len(re.findall(r"\bbegin\b", code)) + len(re.findall(r"\bcase[zx]?\b", code))
            block_depth -= len(re.findall(r"\bend\b", code)) + len(re.findall(r"\bendcase\b", code))
            if re.search(r"\bbegin\b", code):
                block_started = True
            if block_started and block_depth <= 0:
                in_block = False
            elif not block_started and not starts_block and stripped.endswith(";") and block_depth <= 0:
                in_block = False
        if re.search(r"\bendfunction\b", code):
            in_function = False
        if in_assign and stripped.endswith(";"):
            in_assign = False


def statement_region(code, continuation):
    """Span of the line that a fault may touch and the name it drives.

    The name is None on a continuation line (the statement's own target
    applies) and "" on a branch condition."""
    stripped = code.strip()
    if BLOCK_ONLY.match(code):
        return None
    if continuation:
        start = len(code) - len(code.lstrip())
        return start, len(code.rstrip()), None
    condition = re.match(r"^\s*(end\s+else\s+)?(else\s+)?if\s*\(", code)
    if condition:
        start, stop = parens_span(code, condition.end() - 1)
        if RESET_TEST.match(code[start:stop]):
            return None
        return start, stop, ""
    if re.match(r"^\s*return\b", code):
        start = code.index("return") + len("return")
        return start, len(code.rstrip().rstrip(";")), "result"
    if SKIPPED_START.match(code):
        return None
    label = CASE_LABEL.match(code)
    offset = 0
    if label and "?" not in stripped[:label.end()]:
        offset = label.end()
        code = " " * offset + code[offset:]
    assignment = LHS.match(code)
    if not assignment:
        return None
    name = assignment.group(2).split("[")[0].replace(".", "_")
    stop = len(code.rstrip())
    if code.rstrip().endswith(";"):
        stop -= 1
    return assignment.end(), stop, name


# Fault operators, in a fixed order. Each returns the new text of the region
# or None when it does not apply.

def mask_ranges(text):
    """Blank out range selects and part selects, where a changed bound would
    only make a width error."""
    masked = list(text)
    for match in re.finditer(r"\[[^\[\]]*:[^\[\]]*\]", text):
        for position in range(match.start(), match.end()):
            masked[position] = "#"
    for match in re.finditer(r"\b\d+'[sS]?[bBdDhHoO][0-9a-fA-F_xXzZ]+|\(\s*[\w\s*+-]+\)\s*'\(|\b\w+'\(", text):
        for position in range(match.start(), match.end()):
            masked[position] = "#"
    return "".join(masked)


def operand_before(text, position):
    before = text[:position].rstrip()
    return bool(before) and (before[-1].isalnum() or before[-1] in "_)]}'#")


def replace_first(pattern, replacement, check=None):
    def operator(region):
        masked = mask_ranges(region)
        for match in re.finditer(pattern, masked):
            if check and not check(masked, match):
                continue
            new = replacement(match, region) if callable(replacement) else replacement
            return region[:match.start()] + new + region[match.end():]
        return None
    return operator


def binary(masked, match):
    return operand_before(masked, match.start())


def flip_constant(region):
    match = re.search(r"\b1'b([01])\b|(?<![\w'])'([01])\b", region)
    if not match:
        return None
    if match.group(1) is not None:
        new = "1'b" + ("1" if match.group(1) == "0" else "0")
    else:
        new = "'" + ("1" if match.group(2) == "0" else "0")
    return region[:match.start()] + new + region[match.end():]


def drop_not(region):
    match = re.search(r"!(?!=)|~(?![&|^])", region)
    if not match:
        return None
    return region[:match.start()] + region[match.end():]


def index_plus_one(region):
    masked = mask_ranges(region)
    for match in re.finditer(rf"\b({IDENT})\[([^\[\]:#]+)\]", masked):
        if match.group(1) in ("begin", "end"):
            continue
        start, stop = match.start(2), match.end(2)
        return region[:start] + region[start:stop] + " + 1" + region[stop:]
    return None


def swap_branches(region):
    masked = mask_ranges(region)
    if masked.count("?") != 1 or masked.count(":") != 1:
        return None
    question, colon = masked.index("?"), masked.index(":")
    if colon < question:
        return None
    first = region[question + 1:colon]
    second = region[colon + 1:]
    if second.count("(") != second.count(")") or first.count("(") != first.count(")"):
        return None
    return (region[:question + 1] + " " + second.strip() + " :" +
            (" " if first.startswith(" ") else "") + first.strip() +
            (" " if first.endswith(" ") else ""))


def negate_condition(region):
    if not region.strip():
        return None
    return "!(" + region + ")"


OPERATORS = [
    ("eq_to_ne", replace_first(r"(?<![=!<>])==(?!=)", "!=")),
    ("ne_to_eq", replace_first(r"!=(?!=)", "==")),
    ("lt_to_le", replace_first(r"(?<![<-])<(?![<=-])", "<=", binary)),
    ("le_to_lt", replace_first(r"(?<!<)<=", "<", binary)),
    ("gt_to_ge", replace_first(r"(?<![>-])>(?![>=])", ">=", binary)),
    ("ge_to_gt", replace_first(r"(?<!>)>=", ">", binary)),
    ("land_to_lor", replace_first(r"&&", "||")),
    ("lor_to_land", replace_first(r"\|\|", "&&")),
    ("plus_to_minus", replace_first(r"(?<![+])\+(?![+:=])", "-", binary)),
    ("minus_to_plus", replace_first(r"(?<![-])-(?![-:>=])", "+", binary)),
    ("xor_to_or", replace_first(r"(?<![~])\^(?![~=])", "|", binary)),
    ("and_to_or", replace_first(r"(?<![&~])&(?![&=])", "|", binary)),
    ("or_to_and", replace_first(r"(?<![|~])\|(?![|=])", "&", binary)),
    ("shift_left_to_right", replace_first(r"(?<!<)<<(?![<=])", ">>")),
    ("shift_right_to_left", replace_first(r"(?<!>)>>(?![>=])", "<<")),
    ("flip_constant", flip_constant),
    ("drop_not", drop_not),
    ("index_plus_one", index_plus_one),
    ("swap_branches", swap_branches),
    ("negate_condition", None),
]


def applicable(line, region, is_condition):
    start, stop = region
    text = line[start:stop]
    faults = []
    for name, operator in OPERATORS:
        if name == "negate_condition":
            new = negate_condition(text) if is_condition else None
        else:
            new = operator(text)
        if new is not None and new != text:
            faults.append((name, line[:start] + new + line[stop:]))
    return faults


# Candidates

DECLARATION = re.compile(rf"^\s*(?:(?:input|output|inout)\s+)?(logic|wire|reg|bit|{IDENT})\s+"
                         rf"(?:signed\s+)?((?:\[[^\]]*\]\s*)*)({IDENT})\s*[;,=\[]?")


def flag_names(path):
    """Names declared one bit wide or with an enumerated type."""
    flags = set()
    for line in path.read_text().splitlines():
        match = DECLARATION.match(strip_comment(line))
        if not match or match.group(1) in ("assign", "return", "if", "else", "begin", "end"):
            continue
        kind, packed, name = match.groups()
        if (kind in ("logic", "wire", "reg", "bit") and not packed.strip()) or kind.endswith("_e"):
            flags.add(name)
    return flags


def is_control(target, flags):
    if target in flags:
        return True
    return any(word in CONTROL_WORDS for word in target.lower().split("_"))


def unit_of(name):
    for unit, files in UNITS.items():
        if name in files:
            return unit
    return None


def shipped_files():
    names = []
    for raw in (ROOT / FILELIST).read_text().splitlines():
        token = re.sub(r"(//|#).*", "", raw).strip()
        if token:
            names.append(token)
    return names


def changed_lines(revision, path_text):
    """Line numbers of the file as it is now that differ from the revision."""
    result = subprocess.run(["git", "diff", "--no-color", "--no-ext-diff", "-U0", revision, "--", path_text],
                            cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"draw.py: git diff against {revision} failed: {result.stderr.strip()}")
    numbers = set()
    for match in re.finditer(r"^@@ -\d+(?:,\d+)? \+(\d+)(?:,(\d+))? @@", result.stdout, re.M):
        first = int(match.group(1))
        length = 1 if match.group(2) is None else int(match.group(2))
        numbers.update(range(first, first + length))
    return numbers


def candidates(changed_since=None):
    found = []
    for path_text in shipped_files():
        name = Path(path_text).name
        if name in NOT_DRAWN:
            continue
        changed = changed_lines(changed_since, path_text) if changed_since else None
        unit = unit_of(name)
        if unit is None:
            sys.exit(f"draw.py: {path_text} is in {FILELIST} but in no unit, add it to UNITS")
        flags = flag_names(ROOT / path_text)
        for number, line, region, target in behavioural_lines(ROOT / path_text):
            if changed is not None and number not in changed:
                continue
            is_condition = target == ""
            faults = applicable(line, region, is_condition)
            if not faults:
                continue
            control = is_condition or is_control(target, flags)
            found.append({
                "key": f"{path_text}:{number}",
                "unit": unit,
                "file": path_text,
                "line": number,
                "old": line,
                "class": "control" if control else "datapath",
                "faults": faults,
            })
    return found


# Seeded shuffling

def random_source(seed, directory, label):
    """A fixed byte stream from the seed string, so shuf draws the same way on
    every machine."""
    path = Path(directory) / f"random_{hashlib.sha256(label.encode()).hexdigest()[:12]}"
    with open(path, "wb") as stream:
        for counter in range(1 << 15):
            stream.write(hashlib.sha256(f"{seed}/{label}/{counter}".encode()).digest())
    return path


def shuffled(items, seed, directory, label):
    source = random_source(seed, directory, label)
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.split()


# Quotas

def quotas(units, count, available):
    """Equal shares, the remainder to the units with the most candidate lines,
    and each share split between control and datapath so the totals are half
    and half."""
    base, extra = divmod(count, len(units))
    shares = {unit: base + (1 if rank < extra else 0) for rank, (unit, _) in
              enumerate(sorted(units.items(), key=lambda item: (-item[1], item[0])))}
    split = {}
    control_first = True
    for unit in UNITS:
        if unit not in shares:
            continue
        share = shares[unit]
        half = share // 2
        if share % 2:
            control, datapath = (half + 1, half) if control_first else (half, half + 1)
            control_first = not control_first
        else:
            control, datapath = half, half
        split[unit] = {"control": control, "datapath": datapath}

    # A unit short of lines of one class takes the rest of its share from the
    # other class, and the next units in order swap as many the other way, so
    # the totals stay half and half
    for unit, room in split.items():
        for kind, other in (("control", "datapath"), ("datapath", "control")):
            short = room[kind] - available.get((unit, kind), 0)
            if short <= 0:
                continue
            room[kind] -= short
            room[other] += short
            for partner, partner_room in split.items():
                while (short > 0 and partner != unit and partner_room[other] > 0
                       and available.get((partner, kind), 0) > partner_room[kind]):
                    partner_room[other] -= 1
                    partner_room[kind] += 1
                    short -= 1
    return split


# Table

def read_table(path):
    if not path.is_file():
        return []
    rows = [line for line in path.read_text().splitlines() if line and not line.startswith("#")]
    return list(csv.DictReader(rows))


def write_rows(path, rows, new_file):
    with open(path, "a", newline="") as stream:
        if new_file:
            stream.write("\n".join(HEADER) + "\n")
        writer = csv.DictWriter(stream, fieldnames=COLUMNS, lineterminator="\n")
        if new_file:
            writer.writeheader()
        writer.writerows(rows)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", default=DEFAULT_SEED, help="seed string of the draw")
    parser.add_argument("--count", type=int, default=30, help="rows to add")
    parser.add_argument("--units", default="", help="comma-separated units to draw from (default: all)")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--changed-since", metavar="REVISION", default="",
                        help="draw only lines added or changed since this git revision")
    parser.add_argument("--list", action="store_true", help="print the candidate lines and stop")
    args = parser.parse_args()

    pool = candidates(args.changed_since or None)
    chosen_units = [unit for unit in args.units.split(",") if unit] or list(UNITS)
    unknown = [unit for unit in chosen_units if unit not in UNITS]
    if unknown:
        parser.error(f"unknown units {', '.join(unknown)}")
    pool = [item for item in pool if item["unit"] in chosen_units]

    if args.list:
        for item in pool:
            print(f"{item['unit']:11} {item['class']:8} {item['key']:32} {item['old'].strip()}")
        counts = {}
        for item in pool:
            counts[(item["unit"], item["class"])] = counts.get((item["unit"], item["class"]), 0) + 1
        for (unit, kind), number in sorted(counts.items()):
            print(f"{unit:11} {kind:8} {number}")
        return 0

    existing = read_table(args.table)
    taken = {(row["file"], row["old"]) for row in existing}
    pool = [item for item in pool if (item["file"], item["old"]) not in taken]
    by_key = {item["key"]: item for item in pool}
    per_unit = {}
    available = {}
    for item in pool:
        per_unit[item["unit"]] = per_unit.get(item["unit"], 0) + 1
        available[(item["unit"], item["class"])] = available.get((item["unit"], item["class"]), 0) + 1
    wanted = quotas(per_unit, args.count, available)

    picked = []
    with tempfile.TemporaryDirectory() as directory:
        order = shuffled(sorted(by_key, key=lambda key: (key.split(":")[0], int(key.split(":")[1]))),
                         args.seed, directory, "lines")
        for key in order:
            item = by_key[key]
            room = wanted[item["unit"]]
            if room[item["class"]] > 0:
                room[item["class"]] -= 1
                picked.append(item)
        short = {unit: room for unit, room in wanted.items() if any(room.values())}
        if short:
            sys.exit(f"draw.py: too few candidate lines for {short}")

        # Rows in file order, each with its fault drawn from the operators that apply
        picked.sort(key=lambda item: (list(UNITS).index(item["unit"]), item["file"], item["line"]))
        numbers = [int(row["id"].lstrip("m")) for row in existing]
        if args.table.is_file():
            numbers += [int(number) for number in re.findall(r"^# m(\d+) left the table", args.table.read_text(), re.M)]
        next_number = max(numbers, default=0) + 1
        rows = []
        for item in picked:
            names = [name for name, _ in item["faults"]]
            name = shuffled(names, args.seed, directory, item["key"])[0]
            new = dict(item["faults"])[name]
            rows.append({
                "id": f"m{next_number:02d}",
                "unit": item["unit"],
                "file": item["file"],
                "line": item["line"],
                "class": item["class"],
                "operator": name,
                "old": item["old"],
                "new": new,
                "test": DEFAULT_TEST.get(Path(item["file"]).name, "none"),
                "status": f"drawn with seed '{args.seed}'",
            })
            next_number += 1

    write_rows(args.table, rows, not args.table.is_file())
    for row in rows:
        print(f"{row['id']} {row['unit']:11} {row['class']:8} {row['file']}:{row['line']} {row['operator']}")
    print(f"{len(rows)} rows added to {args.table.relative_to(ROOT) if args.table.is_relative_to(ROOT) else args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
