#!/usr/bin/env python3
# Mutant line draw
#
# usage: dv/mutants/draw.py <table> [--control N] [--datapath N] [--source WORD]
# Lists the mutable RTL lines, shuffles them with shuf under a fixed random
# source and adds the drawn lines to the table. An existing table keeps every
# row, and new rows take the next free ids.
import argparse
import os
import re
import subprocess
import sys

FILE_LIST = "rtl/cz_acl.f"

# The RAM wrappers stand in for SRAM macros and carry no design logic
SKIPPED_FILES = {"rtl/cz_ram_1p.sv", "rtl/cz_ram_1r1w.sv"}

# At most this many drawn lines per file, so the draw spreads across units
PER_FILE = 2

# The test that covers each file, as list/run. The unit benches come first
# because they build and run in seconds. Files with no unit bench of their
# own go to the shortest top-level run that passes through them.
TOP_RUN = "top/random_mix_min_birch"
UNIT_RUNS = {
    "rtl/cz_bucket_match.sv": "bucket_match/bucket_match_slots8_leaves64_second_seed",
    "rtl/cz_bucket_shared.sv": "bucket_match/bucket_match_slots8_leaves64_second_seed",
    "rtl/cz_bucket_lane.sv": "bucket_match/bucket_match_slots8_leaves64_second_seed",
    "rtl/cz_bucket_control.sv": "bucket_match/bucket_match_slots8_leaves64_second_seed",
    "rtl/cz_bucket_bank_group.sv": "bucket_match/bucket_match_slots8_leaves64_second_seed",
    "rtl/cz_bucket_compare.sv": "bucket_match/bucket_match_slots8_leaves64_second_seed",
    "rtl/cz_priority_tree.sv": "bucket_match/bucket_match_slots8_leaves64_second_seed",
    "rtl/cz_write_queue.sv": "bucket_match/bucket_match_slots8_leaves64_second_seed",
    "rtl/cz_tree_write_encode.sv": "bucket_match/bucket_match_slots8_leaves64_second_seed",
    "rtl/cz_write_encode.sv": "bucket_match/bucket_match_slots8_leaves64_second_seed",
    "rtl/cz_ecc_ram.sv": "ecc_ram/ecc_ram_first",
    "rtl/cz_ecc_ram_1r1w.sv": "ecc_ram/ecc_ram_first",
    "rtl/cz_ecc_inject.sv": "ecc_ram/ecc_ram_first",
    "rtl/cz_ecc_read_decode.sv": "ecc_ram/ecc_ram_first",
    "rtl/cz_secded_encode.sv": "ecc_ram/ecc_ram_first",
    "rtl/cz_secded_decode.sv": "ecc_ram/ecc_ram_first",
    "rtl/cz_hit_counters.sv": "hit_counters/hit_counters_sum_saturation",
    "rtl/cz_hit_counter_host.sv": "hit_counters/hit_counters_sum_saturation",
    "rtl/cz_hit_counter_bank.sv": "hit_counters/hit_counters_traffic",
    "rtl/cz_hit_counter_group.sv": "hit_counters/hit_counters_sum_saturation",
    "rtl/cz_placement.sv": "placement/placement_minimum_build",
    "rtl/cz_placement_counter.sv": "placement/placement_minimum_build",
    "rtl/cz_update_recut.sv": "update_recut/update_recut_random_busy_lanes",
    "rtl/cz_acl_control.sv": TOP_RUN,
}

# Names that mark a line as control logic
CONTROL_WORDS = re.compile(
    r"valid|ready|enable|push|pop|full|empty|grant|busy|done|count|state|"
    r"credit|pending|request|accept|stall|hold|start|last|first|wait|fire|"
    r"commit|drain|init|phase|active|issue|retire|fatal|interlock|barrier|"
    r"select|take|taken|priority|sweep|scrub|timer|interval|allow|execute|"
    r"advance|stop|idle|irq|raise|held|forward|load|known|conflict|enter|live|clear|flush|_en\b|_we\b|write\b|read\b|\bwe\b|\bre\b")

DECLARATION = re.compile(
    r"^\s*(logic|wire|reg|bit|int|integer|byte|shortint|longint|genvar|"
    r"localparam|parameter|typedef|input|output|inout|import|module|"
    r"function|task|automatic|static|const|var|struct|enum|union|"
    r"for|foreach|while|repeat|generate|endgenerate|package|"
    r"assert|assume|cover|property|sequence|`)\b")

# Operators in their fixed order. A line takes the first one that applies.
# Each entry is a name, a pattern on the expression part, and the text that
# replaces the first match.
OPERATORS = [
    ("and_to_or", re.compile(r"&&"), "||"),
    ("or_to_and", re.compile(r"\|\|"), "&&"),
    ("equal_to_unequal", re.compile(r"=="), "!="),
    ("unequal_to_equal", re.compile(r"!="), "=="),
    ("greater_equal_to_greater", re.compile(r">="), ">"),
    ("less_equal_to_less", re.compile(r"<="), "<"),
    ("greater_to_greater_equal", re.compile(r"(?<![-=>])>(?![>=])"), ">="),
    ("less_to_less_equal", re.compile(r"(?<![<])<(?![<=])"), "<="),
    ("plus_to_minus", re.compile(r"(?<=[\w)\]'] )\+(?= [\w('])"), "-"),
    ("minus_to_plus", re.compile(r"(?<=[\w)\]'] )-(?= [\w('])"), "+"),
    ("one_to_zero", re.compile(r"1'b1"), "1'b0"),
    ("zero_to_one", re.compile(r"1'b0"), "1'b1"),
    ("zeros_to_ones", re.compile(r"(?<![\w'])'0"), "'1"),
    ("ones_to_zeros", re.compile(r"(?<![\w'])'1"), "'0"),
    ("or_to_and_bitwise", re.compile(r"(?<=[\w)\]] )\|(?= [\w(])"), "&"),
    ("and_to_or_bitwise", re.compile(r"(?<=[\w)\]] )&(?= [\w(])"), "|"),
    ("xor_to_or", re.compile(r"(?<=[\w)\]] )\^(?= [\w(])"), "|"),
    ("drop_not", re.compile(r"!(?!=)"), ""),
    ("drop_invert", re.compile(r"~(?![&|^])"), ""),
]

ASSIGN = re.compile(r"^(\s*(?:assign\s+)?[\w.\[\]:+\-' ]+?\s*(?:<=|=)\s*)(.+;)\s*$")
CONDITION = re.compile(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*)(\(.*\))(\s*(?:begin)?.*)$")
INDEX = re.compile(r"\[([A-Za-z_][\w.]*)\]")


def balanced(text):
    depth = 0
    for char in text:
        depth += {"(": 1, ")": -1}.get(char, 0)
        if depth < 0:
            return False
    return depth == 0


def strip_comment(line):
    return line.split("//", 1)[0].rstrip()


def mutate(prefix, expression, suffix, condition):
    """Apply the first operator that fits, or return None"""
    for name, pattern, replacement in OPERATORS:
        match = pattern.search(expression)
        if match:
            changed = expression[:match.start()] + replacement + expression[match.end():]
            return name, prefix + changed + suffix
    if condition:
        return "invert_condition", prefix + "(!" + expression + ")" + suffix
    match = INDEX.search(expression)
    if match:
        changed = expression[:match.end(1)] + " + 1'b1" + expression[match.end(1):]
        return "index_plus_one", prefix + changed + suffix
    return None


def candidates(path):
    """Yield (line number, kind, operator, old text, new text) for one file"""
    in_header = True
    in_block_comment = False
    reset_depth = 0
    with open(path) as handle:
        lines = handle.read().split("\n")
    for number, raw in enumerate(lines, start=1):
        code = strip_comment(raw)
        if in_block_comment:
            if "*/" in code:
                in_block_comment = False
            continue
        if "/*" in code:
            in_block_comment = "*/" not in code
            continue

        # Skip the module header up to the end of its port list
        if in_header:
            if re.match(r"^\s*\);", code):
                in_header = False
            continue
        # Skip reset branches, whose lines hold reset values and no logic
        if reset_depth:
            for word in re.findall(r"\b(?:begin|end)\b", code):
                reset_depth += 1 if word == "begin" else -1
                if reset_depth == 0:
                    break
            continue
        if re.search(r"\bif\s*\(\s*!\s*rst_n\s*\)", code):
            reset_depth = 1 if re.search(r"\bbegin\b", code) else 0
            continue
        if not code.strip() or DECLARATION.match(code) or not balanced(code):
            continue
        if code.strip().startswith("."):
            continue

        # Skip generate conditions, which are fixed at elaboration
        if re.search(r"\bbegin\s*:\s*g_", code):
            continue

        condition = CONDITION.match(code)
        assign = None if condition else ASSIGN.match(code)
        if condition:
            prefix, expression, suffix = condition.group(1), condition.group(2), condition.group(3)
            if not balanced(expression):
                continue
            kind = "control"
        elif assign:
            prefix, expression, suffix = assign.group(1), assign.group(2), ""
            target = re.sub(r"^\s*assign\s+", "", prefix).split("=")[0].split("<")[0]
            kind = "control" if CONTROL_WORDS.search(target) else "datapath"
        else:
            continue

        result = mutate(prefix, expression, suffix, bool(condition))
        if result is None:
            continue
        operator, new = result
        # Keep the comment of the line as it is
        new = new + raw[len(code):]
        yield number, kind, operator, raw.strip(), new.strip()


def shuffled(items, source):
    text = "".join(item + "\n" for item in items)
    command = f"shuf --random-source=<(yes {source})"
    result = subprocess.run(["bash", "-c", command], input=text, capture_output=True,
                            text=True, check=True)
    return result.stdout.splitlines()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("table")
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--datapath", type=int, default=15)
    parser.add_argument("--source", default="chenzhou")
    arguments = parser.parse_args()

    # List the candidate lines of every RTL file
    with open(FILE_LIST) as handle:
        files = [line.strip() for line in handle if line.strip().endswith(".sv")]
    pool = {}
    for path in files:
        if path in SKIPPED_FILES or path.endswith("_pkg.sv"):
            continue
        for number, kind, operator, old, new in candidates(path):
            pool[f"{path}:{number}"] = (path, number, kind, operator, old, new)
    counts = {kind: sum(1 for row in pool.values() if row[2] == kind)
              for kind in ("control", "datapath")}
    print(f"draw: {len(pool)} candidate lines in {len(files)} files, "
          f"{counts['control']} control, {counts['datapath']} datapath")

    # Keep the rows of an earlier draw and skip their lines
    rows = []
    taken = {}
    if os.path.exists(arguments.table):
        with open(arguments.table) as handle:
            for line in handle:
                if line.startswith("#") or not line.strip():
                    continue
                fields = line.rstrip("\n").split("\t")
                rows.append(fields)
                taken[fields[2]] = taken.get(fields[2], 0) + 1
                pool.pop(f"{fields[2]}:{fields[3]}", None)
        print(f"draw: {len(rows)} rows kept from {arguments.table}")

    # Draw in shuffled order, at most PER_FILE new lines per file
    wanted = {"control": arguments.control, "datapath": arguments.datapath}
    per_file = {}
    drawn = []
    for key in shuffled(sorted(pool), arguments.source):
        path, number, kind, operator, old, new = pool[key]
        if wanted[kind] == 0 or per_file.get(path, 0) >= PER_FILE:
            continue
        wanted[kind] -= 1
        per_file[path] = per_file.get(path, 0) + 1
        drawn.append(pool[key])
    if any(wanted.values()):
        sys.exit(f"draw: FAIL, too few candidate lines, {wanted} still wanted")

    # Append the new rows
    next_id = 1 + max((int(fields[0][1:]) for fields in rows), default=0)
    write_header = not os.path.exists(arguments.table)
    with open(arguments.table, "a") as handle:
        if write_header:
            handle.write(HEADER)
        for path, number, kind, operator, old, new in sorted(drawn, key=lambda row: (row[0], row[1])):
            unit = os.path.basename(path)[:-3]
            test = UNIT_RUNS.get(path, TOP_RUN)
            handle.write("\t".join([f"m{next_id:02d}", unit, path, str(number), kind,
                                    operator, old, new, test, "-"]) + "\n")
            print(f"draw: m{next_id:02d} {kind} {path}:{number} {operator}")
            next_id += 1


HEADER = """\
# Mutants. Every row is a deliberate test bug: a one-line fault that
# dv/mutants/run.sh applies to a copy of rtl/ in the build folder, never to
# the repository, and runs against the named test. Rows were drawn by
# dv/mutants/draw.py, and rows of later draws are added after these.
# Fields, separated by tabs: id, unit, file, line, kind, operator, old text,
# new text, test (list/run), waiver reason or "-".
"""

if __name__ == "__main__":
    main()
