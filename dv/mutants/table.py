HEADER = """\
# Imaichi-DPI RTL mutants
#
# Every row below is a deliberate test bug. It is planted by a one-line text
# replacement in a temporary copy of the tree, never in the product, and the
# named unit test is run against it. A mutant counts as killed only when the
# test fails by one of its checks or its cycle watchdog. A build error or a
# wall-clock time-out is no kill.
#
# Rows are appended by draw.py and results are written by run.py --update.
# Rows M01 to M30 were drawn with the seed imaichi-dpi-mutants-1, M31 with
# imaichi-dpi-mutants-2 and M32 on with imaichi-dpi-mutants-3, one row for
# each file that had none (draw.py --files).
# A row leaves the table only when it does not build or its line is gone.
# A surviving row carries either a test that kills it, a proof of equivalence
# or a waiver in the note column. At most two rows are waived.
"""

COLUMNS = ["id", "file", "line", "unit", "test", "class", "old", "new", "result", "note"]


def read_table(path):
    rows = []
    with open(path) as f:
        for text in f:
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            fields = text.split("\t")
            if fields[0] == "id":
                continue
            fields += [""] * (len(COLUMNS) - len(fields))
            row = dict(zip(COLUMNS, fields))
            row["klass"] = row.pop("class")
            rows.append(row)
    return rows


def write_table(path, rows):
    with open(path, "w") as f:
        f.write(HEADER)
        f.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            values = dict(row, **{"class": row["klass"]})
            f.write("\t".join(str(values.get(c, "")) for c in COLUMNS) + "\n")
