#!/usr/bin/env python3
"""Draw one-line RTL mutants with shuf and write them to the mutant table."""
import argparse
import glob
import hashlib
import os
import re
import subprocess
import sys
import tempfile

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import table  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

# The top level, the core and the shared wrappers are assembly, not units, so no line is drawn there.
SKIP_DIRS = {"include", "lint", "top", "core", "common"}

# First choice of test for a drawn line; a row that needs another test of the suite is set by hand
# before its first run
TEST_BY_FILE = {
    "rtl/fft/mch_reorder.v": "reo_fast",
    "rtl/eqdm/mch_symout.v": "symout_basic",
    "rtl/ioff/mch_ioff.v": "chest_rot_n256_cp16_gp3",
}
TEST_BY_UNIT = {
    "fft": "fft_stall_gap",
    "ctrl": "ctrl_random",
    "cdet": "dcor_noisy_n1024",
    "dcor": "dcor_k2_accum",
    "frac": "dcor_noisy_n1024",
    "bbuf": "bbuf_win256",
    "eqdm": "eqdm_backpressure",
    "chest": "chest_bank_handover",
    "derot": "derot_stall",
    "track": "track_offset_patterns",
    "cond": "cond_agc",
}

# Line classes: a line is control when the signal it assigns (or, without an assignment, any name on
# it) has a part below, else datapath
CONTROL_PARTS = {
    "state", "fsm", "cnt", "count", "counter", "valid", "vld", "ready", "rdy", "en", "ena",
    "enable", "ce", "start", "done", "busy", "go", "last", "first", "abort", "arm", "armed", "hold",
    "req", "ack", "grant", "full", "empty", "ptr", "flush", "stall", "pending", "timeout", "idle",
    "active", "run", "running", "rst", "clear", "clr", "load", "push", "pop", "we", "fire", "take",
    "took", "accept", "issue", "irq", "err", "error", "overflow", "ovf", "tvalid", "tready", "tlast",
    "awvalid", "wvalid", "bvalid", "arvalid", "rvalid", "awready", "wready", "bready", "arready",
    "rready", "wait", "pend", "credit", "addr", "bank", "kind", "mode", "mask",
}
ENABLE_PARTS = {
    "en", "ena", "enable", "ce", "valid", "vld", "ready", "rdy", "load", "push", "pop", "wr", "rd",
    "we", "go", "start", "fire", "take", "accept", "tvalid", "tready", "advance", "shift", "step",
}
KEYWORDS = {
    "assign", "if", "else", "begin", "end", "case", "casez", "endcase", "default", "for", "always",
    "posedge", "negedge", "or", "and", "not", "wire", "reg", "integer", "genvar", "function",
    "endfunction", "input", "output", "signed", "unsigned",
}
SKIP_START = re.compile(
    r"^(input|output|inout|localparam|parameter|integer|genvar|module|endmodule|function|"
    r"endfunction|task|endtask|generate|endgenerate|always|initial|for|case|casez|endcase|"
    r"begin|end|else|`|\)|\(|/\*)\b")
DECLARATION = re.compile(r"^(reg|wire)\b")
RESET_IF = re.compile(r"\bif\s*\(\s*[!~]\s*\w*rst\w*\s*\)")
IDENT = re.compile(r"[A-Za-z_][A-Za-z0-9_$]*")


def names(code):
    return [word for word in IDENT.findall(code) if word not in KEYWORDS]


def has_part(code, parts):
    for word in names(code):
        if set(word.lower().split("_")) & parts:
            return True
    return False


def split_comment(text):
    """Return (code, comment) of one line; block comments are handled by the caller."""
    index = text.find("//")
    if index < 0:
        return text, ""
    return text[:index], text[index:]


def assignment(code):
    """Span of the assignment operator at statement level, or None."""
    depth = 0
    for index, char in enumerate(code):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and code.startswith("<=", index):
            return index, index + 2
        elif depth == 0 and char == "=" and code[index - 1:index] not in ("<", ">", "!", "=") \
                and code[index + 1:index + 2] != "=":
            return index, index + 1
    return None


def condition(code):
    """Span of the condition of an if whose parentheses close on this line."""
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    depth = 0
    for index in range(match.end() - 1, len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            depth -= 1
            if depth == 0:
                return match.end(), index
    return None


def expressions(code):
    """Spans of the line that hold expressions: an if condition and the right side of an assignment."""
    opening = re.search(r"\bif\s*\(", code)
    span = condition(code)
    if opening and span is None:
        return [(opening.end(), len(code))]
    spans = [span] if span else []
    tail = span[1] + 1 if span else 0
    operator = assignment(code[tail:])
    if operator:
        spans.append((tail + operator[1], len(code)))
    elif not span:
        spans.append((0, len(code)))
    return spans


def target(code):
    """Left side of the assignment on the line, or None."""
    opening = re.search(r"\bif\s*\(", code)
    span = condition(code)
    if opening and span is None:
        return None
    tail = span[1] + 1 if span else 0
    operator = assignment(code[tail:])
    if not operator:
        return None
    left = re.sub(r"^\s*(assign\s+|default\s*:|[\w']+\s*:)?", "", code[tail:tail + operator[0]])
    return re.sub(r"\[[^\[\]]*\]", "", left).strip()


def line_class(code):
    """Control or datapath, by the names of the assigned signal or else of the whole line."""
    left = target(code)
    return "control" if has_part(left if left else code, CONTROL_PARTS) else "datapath"


def bracket_depths(code):
    """Nonzero where a position sits in a select or a replication count."""
    depth = 0
    depths = []
    for char in code:
        if char == "[":
            depth += 1
        elif char == "]":
            depth -= 1
        depths.append(depth)
    for match in re.finditer(r"\{\s*(\([^{}]*?\)|\w+)\s*\{", code):
        for index in range(match.start(1), match.end(1)):
            depths[index] += 1
    return depths


def first_match(pattern, code, free=None):
    """First match of pattern inside the expression spans of the line, outside selects when free is given."""
    for start, stop in expressions(code):
        for match in pattern.finditer(code, start, stop):
            if free is None or free[match.start()] == 0:
                return match
    return None


# Operators: each takes the code part of a line and returns the mutated code, or None where it does
# not apply. A row takes the next operator of its class's rotation, and where that operator does not
# apply to a line, the next line of the shuffled list is drawn instead.
def op_invert_condition(code, reset):
    span = condition(code)
    if span is None or RESET_IF.search(code):
        return None
    start, stop = span
    return code[:start] + "!(" + code[start:stop] + ")" + code[stop:]


def op_swap_and_or(code, reset):
    match = first_match(re.compile(r"&&|\|\|"), code)
    if not match:
        return None
    swapped = "||" if match.group() == "&&" else "&&"
    return code[:match.start()] + swapped + code[match.end():]


def op_plus_to_minus(code, reset):
    match = first_match(re.compile(r" \+ "), code, bracket_depths(code))
    if not match:
        return None
    return code[:match.start()] + " - " + code[match.end():]


def op_minus_to_plus(code, reset):
    match = first_match(re.compile(r" - "), code, bracket_depths(code))
    if not match:
        return None
    return code[:match.start()] + " + " + code[match.end():]


def bump(value, width):
    return value + 1 if value + 1 < (1 << width) else value - 1


SIZED = re.compile(r"(\d+)'([dDhHbB])([0-9a-fA-F_]+)")
PLAIN = re.compile(r"(?<![\w'$.])(\d+)(?![\w'{])")


def op_constant(code, reset):
    free = bracket_depths(code)
    sized = first_match(SIZED, code, free)
    plain = first_match(PLAIN, code, free)
    if sized and (plain is None or sized.start() <= plain.start()):
        width, base, digits = int(sized.group(1)), sized.group(2).lower(), sized.group(3)
        value = int(digits.replace("_", ""), {"d": 10, "h": 16, "b": 2}[base])
        changed = bump(value, width)
        text = {"d": str(changed), "h": format(changed, "x"), "b": format(changed, "0%db" % width)}[base]
        return code[:sized.start()] + "%d'%s%s" % (width, sized.group(2), text) + code[sized.end():]
    if plain:
        return code[:plain.start()] + str(int(plain.group(1)) + 1) + code[plain.end():]
    return None


def op_compare(code, reset):
    # relational operators only: shifts and the assignment itself are never matched
    match = first_match(re.compile(r"(?<![<>=!])(<=|>=|<|>)(?![<>=])"), code, bracket_depths(code))
    if not match:
        return None
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    return code[:match.start()] + swap[match.group()] + code[match.end():]


def op_bit_select(code, reset):
    # the upper bound of the first part-select drops by one
    match = first_match(re.compile(r"(?<=[\w\]\)])\[([^\[\]?]+?):([^\[\]?+\-:]+)\]"), code)
    if not match:
        return None
    high, low = match.group(1), match.group(2)
    trailing = re.match(r"^(.*?)-(\d+)$", high)
    if high.isdigit():
        if low.isdigit() and int(high) - 1 < int(low):
            return None
        new_high = str(int(high) - 1)
    elif high.endswith(("+", "-")):
        return None
    elif trailing:
        new_high = "%s-%d" % (trailing.group(1), int(trailing.group(2)) + 1)
    else:
        new_high = high + "-1"
    return code[:match.start(1)] + new_high + code[match.end(1):]


def op_stuck_enable(code, reset):
    span = condition(code)
    if span is None or RESET_IF.search(code):
        return None
    start, stop = span
    if not has_part(code[start:stop], ENABLE_PARTS):
        return None
    return code[:start] + "1'b1" + code[stop:]


def op_drop_reset(code, reset):
    if not reset:
        return None
    match = re.match(r"^(\s*)([\w\[\]]+)\s*<=\s*(.+);\s*$", code)
    if not match or match.group(3).strip() == match.group(2):
        return None
    return "%s%s <= %s;" % (match.group(1), match.group(2), match.group(2))


OPERATORS = [
    ("invert condition", op_invert_condition),
    ("swap and with or", op_swap_and_or),
    ("plus to minus", op_plus_to_minus),
    ("minus to plus", op_minus_to_plus),
    ("constant off by one", op_constant),
    ("compare off by one", op_compare),
    ("bit-select bound off by one", op_bit_select),
    ("stuck enable", op_stuck_enable),
    ("drop reset value", op_drop_reset),
]
# A datapath line never names an enable, so stuck enable is left out of its rotation.
ROTATION = {
    "control": [op for op in OPERATORS],
    "datapath": [op for op in OPERATORS if op[0] != "stuck enable"],
}


def generated(path):
    with open(path) as handle:
        head = "".join(handle.readline() for _ in range(3)).lower()
    return "generated" in head


def unit_of(path):
    return path.split("/")[1]


def test_for(path):
    return TEST_BY_FILE.get(path) or TEST_BY_UNIT.get(unit_of(path), "")


def scan(path):
    """Candidate lines of one file as dicts with line number, text, code part and reset flag."""
    lines = []
    in_block = False
    in_header = False
    reset_depth = 0
    for number, text in enumerate(open(os.path.join(ROOT, path)), 1):
        text = text.rstrip("\n")
        if in_block:
            if "*/" in text:
                in_block = False
            continue
        if "/*" in text:
            if "*/" not in text:
                in_block = True
            continue
        code, _ = split_comment(text)
        stripped = code.strip()
        if stripped.startswith("module"):
            in_header = True
        if in_header:
            in_header = not stripped.endswith(");")
            continue
        in_reset = reset_depth > 0
        if RESET_IF.search(code) and re.search(r"\bbegin\b", code):
            reset_depth = 1
        elif reset_depth > 0:
            for word in re.findall(r"\b(begin|end)\b", code):
                reset_depth += 1 if word == "begin" else -1
                if reset_depth == 0:
                    break
        if not stripped or SKIP_START.match(stripped):
            if not stripped.startswith(("end else if", "else if")):
                continue
        if DECLARATION.match(stripped) and " = " not in stripped:
            continue
        if stripped.startswith(("default:", "endcase")) and "=" not in stripped:
            continue
        lines.append(dict(line=number, text=text, code=code, reset=in_reset))
    return lines


def committed(relative):
    """True when the file is tracked and its working copy matches the last commit."""
    tracked = subprocess.run(["git", "ls-files", "--error-unmatch", relative], cwd=ROOT,
                             stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    changed = subprocess.run(["git", "diff", "--quiet", "HEAD", "--", relative], cwd=ROOT)
    return tracked.returncode == 0 and changed.returncode == 0


def candidates():
    found = {}
    for path in sorted(glob.glob(os.path.join(ROOT, "rtl", "*", "*.v"))):
        relative = os.path.relpath(path, ROOT)
        if unit_of(relative) in SKIP_DIRS or generated(path):
            continue
        # A file that is still being edited would soon leave its rows without their lines.
        if not committed(relative):
            continue
        for entry in scan(relative):
            entry["file"] = relative
            found["%s:%d" % (relative, entry["line"])] = entry
    return found


def random_source(seed, path, size=1 << 20):
    """Write a byte stream for shuf: SHA-256 of the seed and a counter, so every machine draws alike."""
    with open(path, "wb") as handle:
        for counter in range(size // 32):
            handle.write(hashlib.sha256(b"%d:%d" % (seed, counter)).digest())


def shuffle(keys, seed):
    with tempfile.TemporaryDirectory() as folder:
        source = os.path.join(folder, "random")
        random_source(seed, source)
        result = subprocess.run(["shuf", "--random-source=" + source], input="\n".join(keys) + "\n",
                                text=True, stdout=subprocess.PIPE, check=True)
    return result.stdout.split()


def draw(count, seed, rows):
    pool = candidates()
    order = shuffle(sorted(pool), seed)
    taken = {(row["file"], row["old"]) for row in rows}
    per_class = {"control": 0, "datapath": 0}
    for row in rows:
        per_class[row["class"]] += 1
    # ids of rows that left the table are never given again
    used = [row["id"] for row in rows] + [entry["id"] for entry in table.read_left()]
    next_id = max([int(name[1:]) for name in used] + [0]) + 1
    added = []
    for _ in range(count):
        cls = "control" if per_class["control"] <= per_class["datapath"] else "datapath"
        name, operator = ROTATION[cls][per_class[cls] % len(ROTATION[cls])]
        for key in order:
            entry = pool[key]
            old = entry["text"].strip()
            if (entry["file"], old) in taken or line_class(entry["code"]) != cls:
                continue
            code = operator(entry["code"], entry["reset"])
            # the operator does not apply here: draw the next line of the shuffled list
            if code is None or code == entry["code"]:
                continue
            new = (code + entry["text"][len(entry["code"]):]).strip()
            taken.add((entry["file"], old))
            row = dict(id="M%02d" % next_id, unit=unit_of(entry["file"]), file=entry["file"],
                       line=str(entry["line"]), **{"class": cls}, operator=name, old=old, new=new,
                       test=test_for(entry["file"]), status="not run", note="")
            added.append(row)
            next_id += 1
            per_class[cls] += 1
            break
        else:
            sys.exit("no line left for operator '%s' in %s logic" % (name, cls))
    return added


def line_of(row):
    """The line that holds the row's old text now: its own, the one line it moved to, or None."""
    path = os.path.join(ROOT, row["file"])
    if not os.path.exists(path):
        return None
    lines = [text.strip() for text in open(path).read().split("\n")]
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index] == row["old"]:
        return index + 1
    found = [number for number, text in enumerate(lines, 1) if text == row["old"]]
    return found[0] if len(found) == 1 else None


def retire(rows):
    """Take out the rows whose line is gone or whose mutant does not build; return the rows kept.

    A row whose line only moved within its file is followed instead, as --relocate does.
    """
    kept = []
    left = table.read_left()
    for row in rows:
        number = line_of(row)
        if row["status"] == "does not build":
            reason = "Does not build (%s:%s)." % (row["file"], row["line"])
        elif number is None:
            reason = "Line gone (%s:%s was rewritten)." % (row["file"], row["line"])
        else:
            if str(number) != row["line"]:
                print("%s %s: line %s moved to %d" % (row["id"], row["file"], row["line"], number))
                row["line"] = str(number)
            kept.append(row)
            continue
        print("%s leaves the table: %s" % (row["id"], reason))
        left.append(dict(id=row["id"], reason=reason))
    return kept, left


def relocate(rows):
    """Move each row whose old text left its line but stands exactly once elsewhere in the file."""
    for row in rows:
        path = os.path.join(ROOT, row["file"])
        if not os.path.exists(path):
            continue
        lines = [text.strip() for text in open(path).read().split("\n")]
        index = int(row["line"]) - 1
        if index < len(lines) and lines[index] == row["old"]:
            continue
        found = [number for number, text in enumerate(lines, 1) if text == row["old"]]
        if len(found) == 1:
            print("%s %s: line %s moved to %d" % (row["id"], row["file"], row["line"], found[0]))
            row["line"] = str(found[0])
        else:
            print("%s %s: line %s is gone (old text found %d times)" % (row["id"], row["file"], row["line"],
                                                                        len(found)))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=17)
    parser.add_argument("--add", action="store_true", help="append rows to an existing table")
    parser.add_argument("--relocate", action="store_true",
                        help="follow rows whose line moved within its file, and draw nothing")
    parser.add_argument("--retire", action="store_true",
                        help="take out the rows whose line is gone or whose mutant does not build, and draw "
                             "nothing")
    parser.add_argument("--dry-run", action="store_true")
    args = parser.parse_args()

    rows = table.read()
    if args.retire:
        kept, left = retire(rows)
        if not args.dry_run:
            table.write(kept)
            table.write_left(left)
        return
    if args.relocate:
        rows = relocate(rows)
        if not args.dry_run:
            table.write(rows)
        return
    if rows and not args.add:
        sys.exit("the mutant table already has rows: later draws only add rows (--add)")
    added = draw(args.count, args.seed, rows)
    for row in added:
        print("%s %-8s %-8s %s:%s  %s  ->  %s" % (row["id"], row["class"], row["unit"], row["file"],
                                                  row["line"], row["old"], row["new"]))
    if not args.dry_run:
        table.write(rows + added)


if __name__ == "__main__":
    main()
