#!/usr/bin/env python3
# ============================================================================
# mutants.py : draw one-line RTL faults and run them on copies
# ============================================================================
import argparse
import concurrent.futures
import hashlib
import heapq
import itertools
import os
import re
import shlex
import shutil
import signal
import stat
import subprocess
import sys
import threading
import time

TABLE = "dv/mutants/table.tsv"
WAIVERS = "dv/mutants/waivers.tsv"
PROOFS = "dv/mutants/equivalent.tsv"
DRAWS = "dv/mutants/draws.tsv"
TESTS = "dv/tests/tests.txt"
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]
MAX_WAIVERS = 2

# Unit of an RTL file by name prefix, for draws that do not name one
UNITS = {
    "ingress":  ("mqv_host_ingress", "mqv_segmenter", "mqv_ing_"),
    "ibm":      ("mqv_ibm",),
    "dispatch": ("mqv_dispatch",),
    "link":     ("mqv_link", "mqv_pair_seq", "mqv_crc32"),
    "reseq":    ("mqv_reseq",),
    "ebm":      ("mqv_ebm",),
    "regs":     ("mqv_regs", "mqv_arb_ctr"),
    "arbiter":  ("mqv_arbiter", "mqv_arb_engine", "mqv_arb_follower", "mqv_load_mon"),
    "credit":   ("mqv_credit",),
    "ecs":      ("mqv_ecs",),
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

# Outcomes that pass the run. Every other one fails it, including a row whose
# line is gone or that does not build, until that row leaves the table.
PASSING = ("killed", "equivalent", "waived")

# A simulator killed by one of these crashed; it did not fail a check
CRASHES = (signal.SIGSEGV, signal.SIGBUS, signal.SIGILL, signal.SIGFPE, signal.SIGKILL)

SIM_TIMEOUT_FACTOR = 10
SIM_TIMEOUT_MARGIN = 120
BUILD_TIMEOUT = 3600
PROOF_TIMEOUT = 3600
PROOF_JOBS = 4

# Make file that puts every recompiled file at the level of the slow files
SLOW_FILES = "dv/scripts/big_files.mk"


# ============================================================================
# Table and lists
# ============================================================================

def read_tsv(path):
    if not os.path.exists(path):
        return []
    with open(path) as f:
        return [t.rstrip("\n").split("\t") for t in f if t.strip() and not t.startswith("#")]


def read_table():
    return [dict(zip(COLUMNS, fields)) for fields in read_tsv(TABLE) if fields[0] != "id"]


def read_tests():
    tests = {}
    for fields in read_tsv(TESTS):
        parts = " ".join(fields).split()
        tests[parts[0]] = {"kind": parts[1], "target": parts[2], "args": parts[3:]}
    return tests


def read_waivers(ids):
    waived = {}
    for fields in read_tsv(WAIVERS):
        if len(fields) != 2 or not fields[1].strip():
            sys.exit("%s: every waiver needs an id and a reason" % WAIVERS)
        waived[fields[0]] = fields[1]
    if len(waived) > MAX_WAIVERS:
        sys.exit("%s: %d waivers, at most %d are allowed" % (WAIVERS, len(waived), MAX_WAIVERS))
    for ident in waived:
        if ident not in ids:
            sys.exit("%s: %s is not in the table" % (WAIVERS, ident))
    return waived


def read_proofs(ids):
    proofs = {}
    for fields in read_tsv(PROOFS):
        if len(fields) != 4 or not fields[3].strip():
            sys.exit("%s: every proof needs an id, a module, its unmatched signals and a reason"
                     % PROOFS)
        if fields[0] not in ids:
            sys.exit("%s: %s is not in the table" % (PROOFS, fields[0]))
        proofs[fields[0]] = (fields[1], [] if fields[2] == "-" else fields[2].split())
    return proofs


def table_committed():
    inside = subprocess.run(["git", "rev-parse", "--is-inside-work-tree"],
                            capture_output=True, text=True)
    if inside.returncode != 0:
        return True
    tracked = subprocess.run(["git", "ls-files", "--error-unmatch", TABLE], capture_output=True)
    clean = subprocess.run(["git", "diff", "--quiet", "HEAD", "--", TABLE])
    return tracked.returncode == 0 and clean.returncode == 0


# ============================================================================
# Draw
# ============================================================================

def unit_of(path):
    base = os.path.basename(path)
    for unit, prefixes in UNITS.items():
        if base.startswith(prefixes):
            return unit
    return None


def changed_lines(path, since):
    """Numbers of the lines of path added or changed after commit since."""
    diff = subprocess.run(["git", "diff", "-U0", since, "--", path], capture_output=True,
                          text=True, check=True).stdout
    numbers = set()
    for start, count in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        count = 1 if count == "" else int(count)
        numbers.update(range(int(start), int(start) + count))
    return numbers


def candidate_lines(path, since=""):
    """Lines of logic: outside comments, declarations and the assertion block."""
    out = []
    allowed = changed_lines(path, since) if since else None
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
            if allowed is not None and number not in allowed:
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


def random_source(seed, folder):
    """A fixed byte stream for shuf, so that a draw can be repeated."""
    path = os.path.join(folder, "random-%s.bin" % hashlib.sha256(seed.encode()).hexdigest()[:16])
    os.makedirs(folder, exist_ok=True)
    block = hashlib.sha256(("mqv-" + seed).encode()).digest()
    with open(path, "wb") as f:
        for _ in range(4096):
            f.write(block)
            block = hashlib.sha256(block).digest()
    return path


def default_test(path, unit):
    if os.path.basename(path).startswith("mqv_segmenter"):
        return "unit_segmenter"
    return "unit_" + unit


def draw(args):
    """Append args.count rows drawn from args.files; earlier rows are kept as they are."""
    if not table_committed():
        sys.exit("%s has uncommitted changes: commit it before a new draw" % TABLE)
    rows = read_table()
    tests = read_tests()
    files = sorted(set(os.path.normpath(f) for f in args.files))
    for path in files:
        if not (path.startswith("rtl" + os.sep) and path.endswith(".sv") and os.path.isfile(path)):
            sys.exit("%s: not an RTL source under rtl/" % path)
    units = {args.unit or unit_of(path) for path in files}
    if None in units or len(units) != 1:
        sys.exit("the files belong to no unit or to several: give --unit")
    unit = units.pop()

    taken = {(r["file"], r["line"]) for r in rows}
    pool = {"control": [], "data": []}
    for path in files:
        for number, text, pattern, repl, kind in candidate_lines(path, args.since):
            if (path, str(number)) not in taken:
                pool[kind].append((path, number, text, pattern, repl, kind))

    # Half the faults in control logic, the rest in data; a short pool lends to the other
    want = {"control": (args.count + 1) // 2, "data": args.count // 2}
    for kind, other in (("control", "data"), ("data", "control")):
        short = want[kind] - len(pool[kind])
        if short > 0:
            want[kind] -= short
            want[other] += short
    if want["control"] > len(pool["control"]) or want["data"] > len(pool["data"]):
        sys.exit("only %d candidate lines in these files" % (len(pool["control"]) + len(pool["data"])))

    picks = []
    for kind in ("control", "data"):
        if want[kind] == 0:
            continue
        keyed = ["%s:%d" % (p[0], p[1]) for p in pool[kind]]
        source = random_source(args.seed + kind, os.path.join(args.build, "mutants"))
        drawn = subprocess.run(["shuf", "-n", str(want[kind]), "--random-source=" + source],
                               input="\n".join(keyed), capture_output=True, text=True,
                               check=True).stdout.split()
        picks += [p for p in pool[kind] if "%s:%d" % (p[0], p[1]) in drawn]

    # Ids of rows that left the table are never given again
    drawn_ids = [int(n) for fields in read_tsv(DRAWS) if fields[0] != "rows"
                 for n in re.findall(r"M(\d+)", fields[0])]
    next_id = max([int(r["id"][1:]) for r in rows] + drawn_ids + [0]) + 1
    first = next_id
    added = []
    for path, number, text, pattern, repl, kind in picks:
        code = text.split("//")[0]
        new = re.sub(pattern, repl, code.replace("<=", "\0\0"), count=1).replace("\0\0", "<=")
        new += text[len(code):]
        test = args.test or default_test(path, unit)
        if tests.get(test, {}).get("kind") != "unit":
            sys.exit("%s is not a unit test of %s" % (test, TESTS))
        added.append({"id": "M%02d" % next_id, "unit": unit, "file": path, "line": str(number),
                      "kind": kind, "old": text.strip(), "new": new.strip(), "test": test})
        next_id += 1

    with open(TABLE, "a") as f:
        for r in added:
            f.write("\t".join(r[c] for c in COLUMNS) + "\n")
    with open(DRAWS, "a") as f:
        f.write("\t".join(["M%02d-M%02d" % (first, next_id - 1), unit, str(args.count),
                           args.seed, " ".join(files)] + ([args.since] if args.since else []))
                + "\n")
    for r in added:
        print("%s %-8s %-7s %s:%s" % (r["id"], unit, r["kind"], r["file"], r["line"]))
    print("%d rows added to %s; commit it before the first run" % (len(added), TABLE))


# ============================================================================
# Make jobserver shared by every build
# ============================================================================

class Jobserver:
    """Each running row holds one token, and its make takes more from the same fifo.

    Under make -j the tokens come from make's own pool. The slot that make gave
    this script counts as one more token, so that no core waits for a row.
    Waiting callers are served by rank, so that the longest rows start first.
    """

    OWN = b"own"

    def __init__(self, folder, jobs):
        inherited = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        self.own = threading.Lock() if inherited else None
        if inherited:
            self.path = inherited.group(1)
            if not stat.S_ISFIFO(os.stat(self.path).st_mode):
                sys.exit("make's job pool %s is not a fifo" % self.path)
        else:
            self.path = os.path.join(folder, "jobserver.fifo")
            if os.path.exists(self.path):
                os.unlink(self.path)
            os.mkfifo(self.path)
        self.fd = os.open(self.path, os.O_RDWR)
        self.poll_fd = os.open(self.path, os.O_RDWR | os.O_NONBLOCK)
        if not inherited:
            os.write(self.fd, b"+" * jobs)
        self.makeflags = "-j%d --jobserver-auth=fifo:%s" % (jobs, self.path)
        self.waiting = []
        self.waiting_lock = threading.Lock()
        self.tickets = itertools.count()

    def acquire(self, rank=0):
        # Only the caller at the head of the queue takes a token
        entry = (rank, next(self.tickets))
        with self.waiting_lock:
            heapq.heappush(self.waiting, entry)
        while True:
            with self.waiting_lock:
                if self.waiting[0] == entry:
                    token = self.OWN if self.own is not None and self.own.acquire(
                        blocking=False) else self.try_acquire()
                    if token:
                        heapq.heappop(self.waiting)
                        return token
            time.sleep(0.2)

    def try_acquire(self):
        try:
            return os.read(self.poll_fd, 1)
        except BlockingIOError:
            return b""

    def release(self, token):
        if token == self.OWN:
            self.own.release()
        else:
            os.write(self.fd, token)

    def close(self):
        os.close(self.fd)
        os.close(self.poll_fd)
        if self.own is None:
            os.unlink(self.path)


# ============================================================================
# Run
# ============================================================================

def locate(row, root):
    """Line number of the row's old text: its own line, else the nearest copy of it."""
    path = os.path.join(root, row["file"])
    if not os.path.isfile(path):
        return None
    with open(path) as f:
        lines = [t.strip() for t in f]
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1] == row["old"]:
        return number
    found = [i + 1 for i, t in enumerate(lines) if t == row["old"]]
    return min(found, key=lambda n: abs(n - number)) if found else None


def verilator_args(mdir):
    """The arguments that built a unit testbench, from Verilator's own record."""
    records = [f for f in os.listdir(mdir) if f.endswith("__verFiles.dat")]
    if len(records) != 1:
        return None
    with open(os.path.join(mdir, records[0])) as f:
        for text in f:
            if text.startswith("C "):
                return shlex.split(text[2:])[0].split()
    return None


def digest(path):
    with open(path, "rb") as f:
        return hashlib.sha256(f.read()).digest()


# A check of a unit testbench that reports a failure
FAIL_LINE = re.compile(r"^(\[\d+\] )?FAIL\b", re.M)

# Exit code of a test stopped at its first failed check
STOPPED = "stopped"


def call(command, cwd, log, timeout, env=None, stop=None):
    """Exit code (None on time-out) and CPU seconds of a command and its children.

    With stop, a regular expression, the command is ended as soon as its output
    matches, and the exit code is STOPPED.
    """
    seen = os.path.getsize(log) if os.path.exists(log) else 0
    with open(log, "a") as out:
        out.write("$ %s\n" % " ".join(command))
        out.flush()
        child = subprocess.Popen(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT, env=env,
                                 start_new_session=True)
    deadline = time.time() + timeout
    while True:
        pid, status, usage = os.wait4(child.pid, os.WNOHANG)
        if pid:
            child.returncode = os.waitstatus_to_exitcode(status)
            return child.returncode, usage.ru_utime + usage.ru_stime
        if time.time() > deadline:
            os.killpg(child.pid, signal.SIGKILL)
            _, _, usage = os.wait4(child.pid, 0)
            child.returncode = -signal.SIGKILL
            return None, usage.ru_utime + usage.ru_stime
        if stop is not None:
            with open(log, "rb") as f:
                f.seek(seen)
                data = f.read()
            # Only whole lines are searched
            cut = data.rfind(b"\n") + 1
            seen += cut
            if stop.search(data[:cut].decode(errors="replace")):
                os.killpg(child.pid, signal.SIGKILL)
                _, _, usage = os.wait4(child.pid, 0)
                return STOPPED, usage.ru_utime + usage.ru_stime
        time.sleep(0.2)


def closing_line(log):
    """The test's last tally line, else its first error."""
    last = ""
    first_error = ""
    pattern = re.compile(r"^[A-Za-z_0-9]*:? ?[0-9]+ passed, [0-9]+ failed")
    with open(log, errors="replace") as f:
        for text in f:
            if pattern.match(text):
                last = text.strip()
            elif not first_error and re.search(r"%Error|FAIL", text):
                first_error = text.strip()[:160]
    return last or first_error


class Runner:
    """Builds each unit testbench once unmutated, then every row on a copy of it."""

    def __init__(self, args, tests, proofs):
        self.args = args
        self.tests = tests
        self.proofs = proofs
        self.repo = os.getcwd()
        self.root = os.path.abspath(os.path.join(args.build, "mutants"))
        self.skip = {os.path.abspath(args.build), os.path.abspath("build")}
        self.jobserver = Jobserver(self.root, args.jobs)
        self.bases = {}
        self.stops = {}
        self.base_cpu = 0.0
        self.proof_slots = 0

    # Tree copies
    def copy_tree(self, work, row=None, number=0):
        shutil.rmtree(work, ignore_errors=True)
        os.makedirs(work)
        for part in os.listdir(self.repo):
            source = os.path.join(self.repo, part)
            if part.startswith(".") or os.path.abspath(source) in self.skip:
                continue
            if os.path.isdir(source):
                shutil.copytree(source, os.path.join(work, part), symlinks=True)
            else:
                shutil.copy2(source, work)
        if row is None:
            return
        target = os.path.join(work, row["file"])
        with open(target) as f:
            lines = f.readlines()
        text = lines[number - 1]
        lines[number - 1] = text[:len(text) - len(text.lstrip())] + row["new"] + "\n"
        with open(target, "w") as f:
            f.writelines(lines)

    # Build on a copy
    def build(self, work, base_mdir, args, log, make_vars):
        """Verilate the copy into a copy of the unit build and recompile what changed.

        A generated file that comes out unchanged gets back its old time stamp, so
        make recompiles only the files that the mutant changed.
        """
        mdir = os.path.join(work, args[args.index("--Mdir") + 1])
        os.makedirs(mdir)

        # Precompiled headers are linked rather than copied, because they are
        # large. One that make will rebuild is unlinked first, since gcc
        # rewrites its output in place and would corrupt the unit build.
        before = {}
        for name in os.listdir(base_mdir):
            source = os.path.join(base_mdir, name)
            path = os.path.join(mdir, name)
            if os.path.isdir(source):
                shutil.copytree(source, path, symlinks=True)
            elif name.endswith(".gch"):
                os.link(source, path)
            else:
                shutil.copy2(source, path)
                if not name.endswith((".o", ".a")) and name != "sim":
                    before[name] = (digest(path), os.stat(path).st_mtime_ns)

        rc, cpu = call(["verilator"] + args, work, log, BUILD_TIMEOUT)
        if rc != 0:
            return None, cpu, "Verilator " + ("timed out" if rc is None else "failed")
        for name, (old, mtime) in before.items():
            path = os.path.join(mdir, name)
            if os.path.isfile(path) and digest(path) == old:
                os.utime(path, ns=(mtime, mtime))

        makefile = [f for f in os.listdir(mdir) if re.fullmatch(r"V\w+\.mk", f)
                    and not f.endswith("_classes.mk")][0]
        command = ["make", "-C", mdir, "-f", makefile] + make_vars
        plan = subprocess.run(command + ["-n"], capture_output=True, text=True).stdout
        for name in set(re.findall(r"-o\s+(\S+\.gch)\b", plan)):
            if os.path.exists(os.path.join(mdir, name)):
                os.unlink(os.path.join(mdir, name))
        env = dict(os.environ, MAKEFLAGS=self.jobserver.makeflags)
        if shutil.which("ccache"):
            command.append("OBJCACHE=ccache")
            env.setdefault("CCACHE_DIR", os.path.join(os.path.abspath(self.args.build), "ccache"))
        rc, more = call(command, work, log, BUILD_TIMEOUT, env)
        if rc != 0:
            return None, cpu + more, "C++ build " + ("timed out" if rc is None else "failed")
        return mdir, cpu + more, ""

    def test(self, mdir, work, entry, log, timeout, stop=None):
        binary = os.path.join(mdir, "sim")
        command = [binary, "+verilator+rand+reset+2", "+verilator+seed+1"] + entry["args"]
        rc, cpu = call(command, work, log, timeout, stop=stop)
        last = closing_line(log)
        if rc == STOPPED:
            return "fail", "stopped at its first failed check: " + last, cpu
        if rc is None:
            return "time-out", last, cpu
        if rc < 0 and -rc in CRASHES:
            return "crash", last, cpu
        if rc == 0 and re.search(r"\b0 failed\b", last):
            return "pass", last, cpu
        return "fail", last, cpu

    # Unmutated unit builds
    def start_base(self, target):
        if target not in self.bases:
            self.bases[target] = concurrent.futures.Future()
        return self.bases[target]

    def logged_pass(self, source, test):
        """Wall seconds of a passing run of test by run_tests.sh on this build, else None."""
        log = os.path.join(self.args.build, "logs", test + ".log")
        try:
            with open(log + ".rc") as f:
                rc, seconds = f.read().split()[:2]
            if os.path.getmtime(log + ".rc") < os.path.getmtime(os.path.join(source, "sim")):
                return None
        except (OSError, ValueError):
            return None
        last = closing_line(log)
        if rc != "0" or not re.search(r"\b0 failed\b", last):
            return None
        return max(float(seconds), 1.0)

    def run_base(self, target, test):
        """Run one unit testbench as make unit built it; a failure stops its rows."""
        future = self.bases[target]
        entry = self.tests[test]
        token = self.jobserver.acquire(-1)
        try:
            source = os.path.abspath(os.path.join(self.args.build, "unit", target))
            args = verilator_args(source) if os.path.isdir(source) else None
            if args is None or "--Mdir" not in args or "--binary" not in args:
                future.set_result((None, None, "no unit testbench in %s (run make unit)" % source,
                                   None))
                return
            if "--output-groups" not in args or args[args.index("--output-groups") + 1] != "0":
                future.set_result((None, None, "%s was built with grouped C++ files" % source,
                                   None))
                return

            # The unit build must pass its own test, and its run time sets the rows' limit.
            # A pass that make test logged after this build is taken as it is.
            earlier = self.logged_pass(source, test)
            log = os.path.join(self.args.build, "logs", test + ".log")
            if earlier is not None:
                result, last, cpu, seconds = "pass", "", 0.0, earlier
            else:
                log = os.path.join(self.root, "base_%s.log" % target)
                open(log, "w").close()
                begin = time.time()
                result, last, cpu = self.test(source, self.repo, entry, log, BUILD_TIMEOUT)
                seconds = time.time() - begin
            if result != "pass":
                future.set_result((None, None, "unmutated %s: %s %s" % (test, result, last),
                                   None))
                return

            # Rows verilate on one thread and run make themselves. The few files
            # that a row recompiles are built at -O0, because the row's test
            # stops at its first failed check and runs little of their code.
            make_vars = [args[i + 1] for i, a in enumerate(args) if a == "-MAKEFLAGS"]
            slow = "--file=" + os.path.join(self.repo, SLOW_FILES)
            make_vars += ([] if slow in make_vars else [slow]) + ["ALL_SLOW=1"]
            args[args.index("--Mdir") + 1] = os.path.join("build", "unit", target)
            at = args.index("--binary")
            args[at:at + 1] = ["--cc", "--exe", "--main", "--timing"]
            args += ["--verilate-jobs", "1"]
            limit = seconds * SIM_TIMEOUT_FACTOR + SIM_TIMEOUT_MARGIN

            # A row's test stops at its first failed check, unless the passing
            # run printed a line that reads like one
            with open(log, errors="replace") as f:
                self.stops[target] = None if FAIL_LINE.search(f.read()) else FAIL_LINE
            print("base %-10s test %4.0f s (%s), row limit %4.0f s" % (
                target, seconds, "run by make test" if earlier is not None else
                "%.0f s CPU" % cpu, limit), flush=True)
            self.base_cpu += cpu
            future.set_result((source, args, limit, make_vars))
        except Exception as error:
            future.set_result((None, None, "unmutated build: %r" % error, None))
        finally:
            self.jobserver.release(token)

    # One row
    def run_row(self, row, rank):
        start = time.time()
        try:
            outcome, note, cpu = self.mutate_and_test(row, rank)
        except Exception as error:  # a row that cannot finish fails the run
            outcome, note, cpu = "error", repr(error), 0.0
        print("%s done: %s in %.0f s, %.0f s CPU  %s" % (row["id"], outcome, time.time() - start,
                                                        cpu, note), flush=True)
        return outcome, note, time.time() - start, cpu

    def mutate_and_test(self, row, rank):
        number = locate(row, self.repo)
        if number is None:
            return "line gone", "", 0.0
        note = "" if number == int(row["line"]) else "found at line %d" % number
        entry = self.tests.get(row["test"])
        if entry is None or entry["kind"] != "unit":
            return "error", "%s is not a unit test of %s" % (row["test"], TESTS), 0.0

        if row["id"] in self.proofs:
            # A proof solves its partitions on up to four jobs, taking only free
            # slots, and proofs together leave at least half the slots to the rows
            tokens = [self.jobserver.acquire(rank)]
            while len(tokens) < PROOF_JOBS and self.proof_slots < self.args.jobs // 2:
                token = self.jobserver.try_acquire()
                if not token:
                    break
                tokens.append(token)
                self.proof_slots += 1
            try:
                work = os.path.join(self.root, row["id"])
                self.copy_tree(work, row, number)
                outcome, detail, cpu = self.prove(row, entry, work, len(tokens))
            finally:
                self.proof_slots -= len(tokens) - 1
                for token in tokens:
                    self.jobserver.release(token)
        else:
            base_mdir, args, limit, make_vars = self.bases[entry["target"]].result()
            if base_mdir is None:
                return "error", limit, 0.0
            token = self.jobserver.acquire(rank)
            try:
                work = os.path.join(self.root, row["id"])
                log = os.path.join(self.root, row["id"] + ".log")
                open(log, "w").close()
                self.copy_tree(work, row, number)
                mdir, cpu, problem = self.build(work, base_mdir, args, log, make_vars)
                if mdir is None:
                    outcome, detail = "no build", "%s, see %s" % (problem, log)
                else:
                    result, last, more = self.test(mdir, work, entry, log + ".sim", limit,
                                                   self.stops.get(entry["target"]))
                    cpu += more
                    outcome, detail = {
                        "fail": ("killed", last or "no closing line"),
                        "pass": ("SURVIVED", last),
                        "time-out": ("time-out", "past %.0f s, see %s.sim" % (limit, log)),
                        "crash": ("crash", "see %s.sim" % log),
                    }[result]
            finally:
                self.jobserver.release(token)
        if outcome in PASSING and not self.args.keep:
            shutil.rmtree(work, ignore_errors=True)
        return outcome, "; ".join(n for n in (note, detail) if n), cpu

    # Equivalence proof
    def prove(self, row, entry, work, jobs):
        """eqy on the module that holds the line, every other module a black box.

        Both designs instantiate the same submodules and RAM models, so the mutant is
        equivalent when the logic of its own module is. Signals listed as unmatched
        are not cut points. Their registers start from their reset values, and the
        partitions that hold them are proved sequentially by PDR.
        """
        top, unmatched = self.proofs[row["id"]]
        with open(os.path.join(self.repo, "dv", "unit", entry["target"], "files.f")) as f:
            sources = [t.strip() for t in f if t.strip() and not t.startswith("#")]
        if os.path.basename(row["file"]) != top + ".sv" or row["file"] not in sources:
            return "error", "%s is not the module of %s" % (top, row["file"]), 0.0
        boxes = []
        for source in sources:
            name = os.path.basename(source)[:-3]
            if name != top and not name.endswith("_pkg"):
                boxes += ["--blackboxed-module", name]
        log = os.path.join(self.root, row["id"] + ".eqy.log")
        open(log, "w").close()
        cpu = 0.0
        script = []
        for side, root in (("gold", self.repo), ("gate", work)):
            read = ["read_slang -D SYNTHESIS %s %s --top %s" % (
                " ".join(boxes), " ".join(os.path.join(root, s) for s in sources), top),
                    "prep -top %s" % top]
            inits, more = self.reset_values(read, unmatched, work, side, log)
            cpu += more
            script += ["[%s]" % side] + read + [
                "setattr -set init %s w:%s" % (value, name) for name, value in inits] + [""]
        if unmatched:
            script += ["[match *]"] + ["gold-nomatch %s" % name for name in unmatched] + [""]
        script += ["[strategy sat]", "use sat", "depth 1", "",
                   "[strategy pdr]", "use sby", "engine abc pdr", ""]
        config = os.path.join(work, "equivalence.eqy")
        with open(config, "w") as f:
            f.write("\n".join(script))
        rc, more = call(["eqy", "-f", "-j", str(jobs), "-d", os.path.join(work, "eqy"), config],
                        work, log, PROOF_TIMEOUT)
        cpu += more
        if rc is None:
            return "time-out", "eqy ran past %d s" % PROOF_TIMEOUT, cpu
        with open(log, errors="replace") as f:
            proved = "DONE (PASS" in f.read()
        if rc == 0 and proved:
            return "equivalent", "eqy proved %s unchanged" % top, cpu
        return "not proved", "see %s" % log, cpu

    def reset_values(self, read, names, work, side, log):
        """Reset value of each named register with an asynchronous reset."""
        if not names:
            return [], 0.0
        dump = os.path.join(work, "resets_%s.txt" % side)
        script = read + ["tee -q -o %s dump t:$adff t:$adffe" % dump]
        rc, cpu = call(["yosys", "-q", "-p", "; ".join(script)], work, log, PROOF_TIMEOUT)
        if rc != 0:
            return [], cpu
        with open(dump) as f:
            text = f.read()
        found = {}
        for cell in text.split("\n  cell ")[1:]:
            value = re.search(r"parameter \\ARST_VALUE (\S+)", cell)
            output = re.search(r"connect \\Q \\(\S+)\s*$", cell, re.M)
            if value and output:
                found[output.group(1)] = value.group(1)
        return [(name, found[name]) for name in names if name in found], cpu

    def run(self, rows):
        # Longest builds first: a unit's generated code size stands for its build time
        def weight(target):
            mdir = os.path.join(self.args.build, "unit", target)
            if not os.path.isdir(mdir):
                return 0
            return sum(os.path.getsize(os.path.join(mdir, f)) for f in os.listdir(mdir)
                       if f.endswith(".cpp"))

        def target(row):
            return self.tests.get(row["test"], {}).get("target", "")

        order = sorted(rows, key=lambda r: (r["id"] in self.proofs, weight(target(r))),
                       reverse=True)
        needed = {}
        for row in order:
            if row["id"] not in self.proofs and target(row) and locate(row, self.repo):
                needed.setdefault(target(row), row["test"])
        for name in needed:
            self.start_base(name)
        proofs = [row for row in order if row["id"] in self.proofs]
        workers = self.args.jobs + len(needed) + len(proofs)
        rank = {row["id"]: i for i, row in enumerate(order)}
        with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
            futures = {row["id"]: pool.submit(self.run_row, row, rank[row["id"]])
                       for row in proofs}
            for name, test in needed.items():
                pool.submit(self.run_base, name, test)
            futures.update({row["id"]: pool.submit(self.run_row, row, rank[row["id"]])
                            for row in order if row["id"] not in futures})
            results = {row["id"]: futures[row["id"]].result() for row in rows}
        self.jobserver.close()
        return results


def run(args):
    if not table_committed():
        sys.exit("%s has uncommitted changes: the table is committed before any run" % TABLE)
    rows = read_table()
    ids = {r["id"] for r in rows}
    waived = read_waivers(ids)
    proofs = read_proofs(ids)
    if args.ids:
        rows = [r for r in rows if r["id"] in args.ids.split(",")]
    if args.units:
        rows = [r for r in rows if r["unit"] in args.units.split(",")]
    os.makedirs(os.path.join(args.build, "mutants"), exist_ok=True)

    start = time.time()
    runner = Runner(args, read_tests(), proofs)
    results = runner.run(rows)
    tally = {}
    failed = 0
    total_cpu = 0.0
    for row in rows:
        outcome, note, seconds, cpu = results[row["id"]]
        total_cpu += cpu
        if outcome == "SURVIVED" and row["id"] in waived:
            outcome, note = "waived", waived[row["id"]]
        tally[outcome] = tally.get(outcome, 0) + 1
        failed += outcome not in PASSING
        print("%s %-8s %-10s %5.0f s %6.0f s CPU  %s:%s  %s  %s" % (
            row["id"], row["unit"], outcome, seconds, cpu, row["file"], row["line"], row["test"],
            note))
        if outcome in ("no build", "line gone"):
            print("    the row leaves the table, with its reason in the table's notes")
    caught = tally.get("killed", 0) + tally.get("equivalent", 0) + tally.get("waived", 0)
    print("mutants: %s in %.0f s, %.0f s CPU (%.0f s of it for the unmutated units)" % (
        ", ".join("%d %s" % (n, k) for k, n in sorted(tally.items())), time.time() - start,
        total_cpu + runner.base_cpu, runner.base_cpu))
    print("mutants: %d passed, %d failed" % (caught, failed))
    return 1 if failed or caught == 0 else 0


# ============================================================================
# Command line
# ============================================================================

def main():
    parser = argparse.ArgumentParser(description="Deliberate one-line RTL faults, run on copies")
    parser.add_argument("--build", default="build")
    sub = parser.add_subparsers(dest="cmd", required=True)
    d = sub.add_parser("draw", help="append rows drawn from the given files")
    d.add_argument("--files", nargs="+", required=True)
    d.add_argument("--count", type=int, required=True)
    d.add_argument("--seed", required=True)
    d.add_argument("--unit", default="")
    d.add_argument("--test", default="")
    d.add_argument("--since", default="", help="only lines changed after this commit")
    r = sub.add_parser("run", help="apply each row to a copy and run its test")
    r.add_argument("--jobs", type=int, default=os.cpu_count())
    r.add_argument("--ids", default="")
    r.add_argument("--units", default="")
    r.add_argument("--keep", action="store_true", help="keep the copies of passing rows")
    args = parser.parse_args()
    return draw(args) if args.cmd == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main() or 0)
