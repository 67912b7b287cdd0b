#!/usr/bin/env python3
# ============================================================================
# mutants.py : draw one-line RTL faults and run them on copies
# ============================================================================
"""draw: append rows to dv/mutants/table.tsv (existing rows are kept).
run:  apply each row to a copy of the tree and run its test there.

These are deliberate test bugs. They are applied to copies under build/,
never to the RTL in rtl/.
"""
import argparse
import concurrent.futures
import hashlib
import os
import re
import shutil
import subprocess
import sys

TABLE = "dv/mutants/table.tsv"
WAIVERS = "dv/mutants/waivers.tsv"
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

# Unit of each RTL file, by name prefix, and its share of the 30 faults
UNITS = {
    "ingress":  (("mqv_host_ingress", "mqv_segmenter", "mqv_ing_"), 4),
    "ibm":      (("mqv_ibm",), 5),
    "dispatch": (("mqv_dispatch",), 4),
    "link":     (("mqv_link", "mqv_pair_seq", "mqv_crc32"), 5),
    "reseq":    (("mqv_reseq",), 4),
    "ebm":      (("mqv_ebm",), 5),
    "regs":     (("mqv_regs",), 3),
}

# Fixed operator list: (pattern, replacement, kind)
OPERATORS = [
    (r"==", "!=", "control"),
    (r"!=", "==", "control"),
    (r"&&", "||", "control"),
    (r"\|\|", "&&", "control"),
    (r"(?<![<>=!])>=(?!=)", ">", "control"),
    (r"(?<![<>=!])>(?![=>])", ">=", "control"),
    (r"(?<![<>=!])<(?![=<])", "<=", "control"),
    (r"1'b1", "1'b0", "control"),
    (r"1'b0", "1'b1", "control"),
    (r"(?<=\w)\s\+\s(?=\w)", " - ", "data"),
    (r"(?<=\w)\s-\s(?=\w)", " + ", "data"),
    (r"\s&\s", " | ", "data"),
    (r"\s\|\s", " & ", "data"),
    (r"\s\^\s", " & ", "data"),
]


def unit_of(path):
    base = os.path.basename(path)
    for unit, (prefixes, _) in UNITS.items():
        if base.startswith(prefixes):
            return unit
    return None


def candidate_lines(path):
    """Lines of logic: outside comments, declarations and the assertion block."""
    out = []
    in_asserts = False
    with open(path) as f:
        for number, text in enumerate(f, 1):
            code = text.split("//")[0]
            stripped = code.strip()
            if stripped.startswith("`ifndef SYNTHESIS"):
                in_asserts = True
            if in_asserts:
                if stripped.startswith("`endif"):
                    in_asserts = False
                continue
            if not stripped or stripped.startswith(("logic", "localparam", "parameter", "input",
                                                    "output", "typedef", "import", "module",
                                                    "`", "for (genvar")):
                continue
            # Nonblocking assignments are not a comparison
            probe = code.replace("<=", "\0\0")
            for pattern, replacement, kind in OPERATORS:
                if re.search(pattern, probe):
                    out.append((number, text.rstrip("\n"), pattern, replacement, kind))
                    break
    return out


def draw(args):
    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    next_id = max([int(r["id"][1:]) for r in rows] or [0]) + 1
    files = sorted(os.path.join("rtl", f) for f in os.listdir("rtl") if f.endswith(".sv"))
    for unit, (_, share) in UNITS.items():
        have = sum(1 for r in rows if r["unit"] == unit)
        if have >= share:
            continue
        pool = {"control": [], "data": []}
        for path in files:
            if unit_of(path) != unit:
                continue
            for number, text, pattern, repl, kind in candidate_lines(path):
                if (path, str(number)) not in taken:
                    pool[kind].append((path, number, text, pattern, repl, kind))
        picks = []
        for kind in ("control", "data"):
            want = (share - have + (1 if kind == "control" else 0)) // 2
            keyed = ["%s:%d" % (p[0], p[1]) for p in pool[kind]]
            if not keyed or want <= 0:
                continue
            # Lines are drawn by shuf with a fixed random source
            drawn = subprocess.run(
                ["shuf", "-n", str(want), "--random-source=" + random_source(unit + kind)],
                input="\n".join(keyed), capture_output=True, text=True, check=True).stdout.split()
            picks += [p for p in pool[kind] if "%s:%d" % (p[0], p[1]) in drawn]
        for path, number, text, pattern, repl, kind in picks:
            probe = text.split("//")[0].replace("<=", "\0\0")
            new = re.sub(pattern, repl, probe, count=1).replace("\0\0", "<=")
            new += text[len(text.split("//")[0]):]
            rows.append({"id": "M%02d" % next_id, "unit": unit, "file": path, "line": str(number),
                         "kind": kind, "old": text.strip(), "new": new.strip(),
                         "test": default_test(path)})
            next_id += 1
    write_table(rows)
    print("%d rows in %s" % (len(rows), TABLE))


def random_source(seed):
    """A fixed byte stream for shuf, so the draw can be repeated."""
    path = os.path.join("build", "mutants", "random-%s.bin" % seed)
    os.makedirs(os.path.dirname(path), exist_ok=True)
    block = hashlib.sha256(("mqv-" + seed).encode()).digest()
    with open(path, "wb") as f:
        for _ in range(4096):
            f.write(block)
            block = hashlib.sha256(block).digest()
    return path


def default_test(path):
    base = os.path.basename(path)
    if base.startswith("mqv_segmenter"):
        return "unit_segmenter"
    return "unit_" + {"ingress": "ingress", "ibm": "ibm", "dispatch": "dispatch", "link": "link",
                      "reseq": "reseq", "ebm": "ebm", "regs": "regs"}[unit_of(path)]


def read_table():
    if not os.path.exists(TABLE):
        return []
    rows = []
    with open(TABLE) as f:
        for text in f:
            if text.startswith("#") or not text.strip():
                continue
            fields = text.rstrip("\n").split("\t")
            if fields[0] == "id":
                continue
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(rows):
    with open(TABLE, "w") as f:
        f.write("# Deliberate test bugs: each row is applied to a copy of the tree, never to rtl/.\n")
        f.write("\t".join(COLUMNS) + "\n")
        for r in rows:
            f.write("\t".join(r[c] for c in COLUMNS) + "\n")


def run_one(row, root):
    work = os.path.join(root, row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for part in ("rtl", "dv", "Makefile", "syn"):
        src = part
        if os.path.isdir(src):
            shutil.copytree(src, os.path.join(work, part))
        else:
            shutil.copy(src, work)
    target = os.path.join(work, row["file"])
    with open(target) as f:
        lines = f.readlines()
    number = int(row["line"])
    if lines[number - 1].strip() != row["old"]:
        return "gone"
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    with open(target, "w") as f:
        f.writelines(lines)
    test = row["test"]
    make_target = "build/unit/%s/sim" % test[len("unit_"):] if test.startswith("unit_") else "chassis"
    build = subprocess.run(["make", "-C", work, "BUILD=build", "JOBS=2", make_target],
                           capture_output=True, text=True)
    if build.returncode != 0:
        return "no-build"
    result = subprocess.run(["dv/scripts/run_tests.sh", "build", test], cwd=work,
                            capture_output=True, text=True)
    return "killed" if result.returncode != 0 else "SURVIVED"


def run(args):
    rows = read_table()
    if args.units:
        rows = [r for r in rows if r["unit"] in args.units.split(",")]
    root = os.path.abspath(os.path.join(args.build, "mutants"))
    os.makedirs(root, exist_ok=True)
    survived = 0
    counted = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = list(pool.map(lambda row: run_one(row, root), rows))
    waived = read_waivers()
    for row, outcome in zip(rows, outcomes):
        if outcome == "SURVIVED" and row["id"] in waived:
            outcome = "waived: " + waived[row["id"]]
        print("%s %-8s %-10s %s:%s" % (row["id"], row["unit"], outcome, row["file"], row["line"]))
        if outcome in ("gone", "no-build") or outcome.startswith("waived"):
            continue
        counted += 1
        survived += outcome == "SURVIVED"
    print("mutants: %d passed, %d failed" % (counted - survived, survived))
    return 1 if survived or counted == 0 else 0


def read_waivers():
    """At most two survivors may be waived, each with its reason."""
    waived = {}
    with open(WAIVERS) as f:
        for text in f:
            if text.strip() and not text.startswith("#"):
                ident, reason = text.rstrip("\n").split("\t", 1)
                waived[ident] = reason
    if len(waived) > 2:
        sys.exit("more than two mutant waivers")
    return waived


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="cmd", required=True)
    d = sub.add_parser("draw")
    r = sub.add_parser("run")
    r.add_argument("--units", default="")
    r.add_argument("--build", default="build")
    r.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()
    return draw(args) if args.cmd == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main() or 0)
