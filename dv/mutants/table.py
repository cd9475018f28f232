"""Read and write the mutant table, a csv-table held inside mutants.rst."""
import csv
import io
import os

PATH = os.path.join(os.path.dirname(os.path.abspath(__file__)), "mutants.rst")
FIELDS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "status", "note"]
LITERAL = ("old", "new")
DIRECTIVE = ".. csv-table:: Mutant table"
LEFT_TITLE = "Rows that left the table:"
INDENT = "   "


def split(text):
    """Return the text before the table rows, the row lines and the text after them."""
    lines = text.split("\n")
    start = lines.index(DIRECTIVE) + 1
    while lines[start].startswith(INDENT + ":"):
        start += 1
    start += 1
    stop = start
    while stop < len(lines) and lines[stop].startswith(INDENT):
        stop += 1
    return lines[:start], lines[start:stop], lines[stop:]


def read():
    if not os.path.exists(PATH):
        return []
    _, body, _ = split(open(PATH).read())
    text = "\n".join(line[len(INDENT):] for line in body)
    rows = []
    for record in csv.reader(io.StringIO(text), skipinitialspace=True):
        if not record:
            continue
        if len(record) != len(FIELDS):
            raise ValueError("mutant table row with %d fields: %s" % (len(record), record))
        row = dict(zip(FIELDS, record))
        for field in LITERAL:
            value = row[field]
            if not (value.startswith("``") and value.endswith("``")):
                raise ValueError("%s of %s is not a literal: %s" % (field, row["id"], value))
            row[field] = value[2:-2]
        rows.append(row)
    return rows


def write(rows):
    before, _, after = split(open(PATH).read())
    buffer = io.StringIO()
    writer = csv.writer(buffer, lineterminator="\n")
    for row in rows:
        writer.writerow([("``%s``" % row[field]) if field in LITERAL else row[field] for field in FIELDS])
    body = [INDENT + line for line in buffer.getvalue().rstrip("\n").split("\n")]
    with open(PATH, "w") as handle:
        handle.write("\n".join(before + body + after))


def split_left(text):
    """Return the text before the rows that left the table, their entries and the text after them."""
    lines = text.split("\n")
    start = lines.index(LEFT_TITLE)
    rules = [number for number in range(start, len(lines)) if lines[number].startswith("====")]
    if len(rules) < 3:
        raise ValueError("the list of rows that left the table is not a simple table")
    head, body_start, body_stop = rules[0], rules[1] + 1, rules[2]
    entries = []
    for line in lines[body_start:body_stop]:
        name, _, reason = line.partition(" ")
        entries.append(dict(id=name, reason=reason.strip()))
    return lines[:head], entries, lines[body_stop + 1:]


def read_left():
    if not os.path.exists(PATH):
        return []
    return split_left(open(PATH).read())[1]


def write_left(entries):
    before, _, after = split_left(open(PATH).read())
    width = max([len(entry["reason"]) for entry in entries] + [64])
    rule = "==== " + "=" * width
    body = [rule, "Row  Reason", rule] + ["%-4s %s" % (entry["id"], entry["reason"]) for entry in entries] + [rule]
    with open(PATH, "w") as handle:
        handle.write("\n".join(before + body + after))
