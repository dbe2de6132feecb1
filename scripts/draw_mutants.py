#!/usr/bin/env python3
# ============================================================================
# draw_mutants.py : draw the one-line RTL faults of a mutant table
# ============================================================================
import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test"]

# ---- Blocks ----
# Each block has its own units, table, draw seed and tests. Every file of a
# unit maps to a group of tests, and a line's test is the group's broad test
# unless the line names something that one of the group's directed tests
# aims at.
BLOCKS = {
    "acq": {
        "rtl": "rtl",
        "units": ["frontend", "code", "mf", "fft", "nc", "peak", "ctrl"],
        "table": Path("dv/mutants/mutants.tsv"),
        "source": "pasilla",
        "prefix": "M",
        "group_of_file": [
            (r"^rtl/frontend/", "frontend"),
            (r"^rtl/code/", "code"),
            (r"^rtl/mf/", "mf"),
            (r"^rtl/fft/", "fft"),
            (r"^rtl/nc/", "fft"),
            (r"^rtl/peak/", "peak"),
            (r"^rtl/ctrl/pa_seq", "seq"),
            (r"^rtl/ctrl/pa_(ctrl_regs|job_stage|job_queue|port_regs)\.sv$", "ctrl_regs"),
        ],
        "default_test": {
            "frontend":  "frontend:random:1:default",
            "code":      "code:random:1:default",
            "mf":        "mf:random:1:default",
            "fft":       "fft:random:5:default",
            "peak":      "peak:random:1:default",
            "seq":       "seq:random:1:default",
            "ctrl_regs": "ctrl_regs:all:1:default",
        },
        "directed_test": {
            "code": [(r"wrap", "code:wrap:4:default")],
            "mf":   [(r"saturat|clip", "mf:strong:1:default")],
            "fft":  [(r"abort", "fft:abort:2:default"),
                     (r"overrun|pending|hazard", "fft:overrun:3:default")],
            "peak": [(r"abort", "peak:abort:4:default"),
                     (r"tie", "peak:ties:3:default")],
        },
    },

    # The lane and the combiner have unit testbenches. The other units are
    # tested at the top level, where smoke and mixed48 are the broad tests
    # and regs is the broad test of the register file.
    "trk": {
        "rtl": "rtl/trk",
        "units": ["input", "chanmem", "lane", "code", "comb", "record", "ctrl"],
        "table": Path("dv/trk/mutants/mutants.tsv"),
        "source": "pasilla-trk",
        "prefix": "T",
        "group_of_file": [
            (r"^rtl/trk/input/", "input"),
            (r"^rtl/trk/chanmem/", "chanmem"),
            (r"^rtl/trk/lane/", "lane"),
            (r"^rtl/trk/code/", "code"),
            (r"^rtl/trk/comb/", "comb"),
            (r"^rtl/trk/record/", "record"),
            (r"^rtl/trk/ctrl/", "ctrl"),
        ],
        "default_test": {
            "input":   "trk:smoke:1:default",
            "chanmem": "trk:mixed48:1:default",
            "lane":    "trk_lane:random:16:default",
            "code":    "trk:mixed48:1:default",
            "comb":    "trk_comb:random:1:default",
            "record":  "trk:mixed48:1:default",
            "ctrl":    "trk:regs:1:default",
        },
        "directed_test": {
            "input":   [(r"\brate|recent", "trk:rate:1:default")],
            "chanmem": [(r"commit", "trk:commit_gaps:1:default"),
                        (r"missed", "trk:start_edges:1:default"),
                        (r"stop", "trk:stop_start:1:default")],
            "lane":    [(r"sat|clamp|_MAX\b|_MIN\b", "trk_lane:saturation:19:default")],
            "code":    [(r"host|grant|gnt|ring|offer|win", "trk:fetch_burst:1:default")],
            "record":  [(r"lost|overflow|full", "trk:fifo_full:1:default")],
            "ctrl":    [(r"\brate", "trk:rate:1:default"),
                        (r"commit|stag|\btag", "trk:commits:1:default"),
                        (r"stamp", "trk:stamps:1:default"),
                        (r"missed", "trk:start_edges:1:default"),
                        (r"stop", "trk:stop_start:1:default")],
        },
    },

    # The blanker and the notch stage have unit testbenches. The requantizer
    # and the control unit are tested at the top level, where random_traffic
    # is the broad test and regs the broad test of the register file.
    "mit": {
        "rtl": "rtl/mit",
        "units": ["blank", "notch", "requant", "ctrl"],
        "table": Path("dv/mit/mutants/mutants.tsv"),
        "source": "pasilla-mit",
        "prefix": "X",
        "group_of_file": [
            (r"^rtl/mit/blank/", "blank"),
            (r"^rtl/mit/notch/", "notch"),
            (r"^rtl/mit/requant/pa_mit_requant", "requant"),
            (r"^rtl/mit/ctrl/pa_mit_ctrl_(input|window|port|irq)?\.?sv$", "ctrl"),
            (r"^rtl/mit/ctrl/pa_mit_ctrl\.sv$", "ctrl"),
        ],
        "default_test": {
            "blank":   "mit_blank:random:6:default",
            "notch":   "mit_notch:random:8:default",
            "requant": "mit:random_traffic:2:default",
            "ctrl":    "mit:regs:1:default",
        },
        "directed_test": {
            "blank":   [(r"run|escape|long", "mit_blank:run_limit:3:default")],
            "notch":   [(r"bound|delta|scale", "mit_notch:bound:2:default"),
                        (r"pole|rescale", "mit_notch:pole:4:default"),
                        (r"lock", "mit_notch:lock:1:default")],
            "requant": [(r"gain|loop|period|target", "mit:gain_limits:1:default")],
            "ctrl":    [(r"\brate|recent", "mit:rate:1:default"),
                        (r"apply|busy|immediate|pending|stag", "mit:apply_edges:1:default"),
                        (r"window|seq|snapshot", "mit:snapshot_reads:1:default")],
        },
    },
}

# Every line of a control folder is control logic.
CONTROL_FOLDERS = ("rtl/ctrl/", "rtl/trk/ctrl/", "rtl/mit/ctrl/")

# ---- Operators ----
# Tried in this order on the code part of a line; the first that applies is
# the line's fault. A leading nonblocking assignment is never an operator.
OPERATORS = [
    ("==",   re.compile(r"(?<![=!<>])==(?!=)"),        "!="),
    ("!=",   re.compile(r"!=(?!=)"),                   "=="),
    ("<=",   re.compile(r"(?<![<=!>])<=(?!=)"),        "<"),
    (">=",   re.compile(r"(?<![>=!<])>=(?!=)"),        ">"),
    ("<",    re.compile(r"(?<![<])<(?![<=])"),         "<="),
    (">",    re.compile(r"(?<![>\-=])>(?![>=])"),      ">="),
    ("&&",   re.compile(r"&&"),                        "||"),
    ("||",   re.compile(r"\|\|"),                      "&&"),
    (" + ",  re.compile(r" \+ "),                      " - "),
    (" - ",  re.compile(r" - "),                       " + "),
    ("1'b1", re.compile(r"\b1'b1\b"),                  "1'b0"),
    ("1'b0", re.compile(r"\b1'b0\b"),                  "1'b1"),
    ("if",   re.compile(r"\bif\s*\("),                 None),
    ("~",    re.compile(r"~(?![&|^])"),                ""),
    ("'0",   re.compile(r"(?<![\w'])'0\b"),            "'1"),
]

NONBLOCKING = re.compile(r"^(\s*(?:[\w']+(?:\s*,\s*[\w']+)*\s*:\s*)?"
                         r"(?:\{[^}]*\}|[A-Za-z_][\w.]*(?:\s*\[[^\]]*\])*(?:\.[\w]+)*)\s*)<=")

# The width of a size cast, as in (WIDTH + 1)'(value), is not an operand: a
# fault there changes a width rather than logic.
CAST_WIDTH = re.compile(r"\((?:[^()]|\([^()]*\))*\)(?=')")

# Lines that are never candidates: declarations (a fault there changes a
# width or a constant rather than logic), loop headers and generate
# conditions (fixed at elaboration, by the build), the reset condition
# (inverting it holds the unit in reset), module headers and port
# connections. The reset value of a data register (one whose name has no
# word of CONTROL_WORDS) is not a candidate either: data registers need no
# reset, so their reset value is free.
SKIPPED = re.compile(
    r"^\s*(input|output|inout|logic|wire|reg|bit|int|integer|typedef|parameter|"
    r"localparam|genvar|module|import|function|task|for|\.\w+\s*\()\b"
    r"|^\s*(end\s+else\s+|else\s+)?if\s*\(\s*!\s*rst_n\s*\)"
    r"|^\s*\.\w+\s*\("
    r"|^\s*\w+\s*\[[^\]]*\]\s+\w+\s*;"
    r"|^\s*[\w:]+_t\b"
    r"|^\s*\)?\s*[\w:]+\s+#\("
    r"|^\s*(end\s+)?(else\s+)?if\s*\(.*\)\s*begin\s*:"
)
RESET_BRANCH = re.compile(r"\bif\s*\(\s*!\s*rst_n\s*\)\s*begin\b")
BLOCK = re.compile(r"\b(begin|end)\b")

# ---- Classes ----
# Control: every line of rtl/ctrl, every if or case condition, and every line
# whose assigned signal (or, without an assignment, any signal) has a word of
# CONTROL_WORDS in its name. Datapath: the rest, that is arithmetic on
# samples, sums, cells, phases and code bits.
CONTROL_WORDS = {
    "state", "valid", "ready", "count", "counter", "pointer", "ptr", "flag",
    "flags", "busy", "done", "start", "enable", "en", "req", "request", "ack",
    "grant", "full", "empty", "last", "first", "final", "abort", "aborted",
    "pending", "active", "swap", "select", "sel", "wrap", "push", "pop",
    "write", "read", "wr", "rd", "load", "alloc", "fill", "stop", "idle",
    "run", "running", "irq", "error", "err", "addr", "address", "slot", "tag",
    "index", "token", "end", "clear", "shift", "hold", "wait", "stall",
    "advance", "step", "next", "mode", "reading", "writing", "guard",
    "discard", "overrun", "sticky", "describe", "describes", "free",
    "answer", "retune", "due", "hit", "restart", "loading", "loaded",
    "dispatch",
}

CONDITION = re.compile(r"^\s*(end\s+)?(else\s+)?(if|case|unique\s+case|priority\s+case)\b")
ASSIGNED = re.compile(r"^\s*(?:assign\s+)?([A-Za-z_][\w.]*)(?:\s*\[[^\]]*\])*(?:\.[\w]+)*\s*(?:<=|=)(?!=)")
IDENTIFIER = re.compile(r"\b[A-Za-z_]\w*\b")


def fail(message):
    sys.exit(f"draw_mutants: error: {message}")


def code_part(text):
    return text.split("//", 1)[0].rstrip()


def balanced(text, start):
    depth = 0
    for index in range(start, len(text)):
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if depth == 0 and text[index] == ")":
            return index + 1
    return -1


# ---- Fault of a line ----
# The first operator that applies, outside the head of a nonblocking
# assignment and outside cast widths
def mutate(code):
    match = NONBLOCKING.match(code)
    head, body = (code[:match.end()], code[match.end():]) if match else ("", code)
    masked = [range(span.start(), span.end()) for span in CAST_WIDTH.finditer(body)]
    for name, pattern, replacement in OPERATORS:
        found = next((match for match in pattern.finditer(body)
                      if not any(match.start() in span for span in masked)), None)
        if not found:
            continue
        if name == "if":
            opening = body.index("(", found.start())
            closing = balanced(body, opening)
            if closing < 0:
                continue
            new_body = body[:opening] + "(!(" + body[opening + 1:closing - 1] + "))" + body[closing:]
        else:
            new_body = body[:found.start()] + replacement + body[found.end():]
        return name, head + new_body
    return None, None


def classify(path, code, by_folder=True):
    if (by_folder and path.startswith(CONTROL_FOLDERS)) or CONDITION.match(code):
        return "control"
    assigned = ASSIGNED.match(code)
    names = [assigned.group(1)] if assigned else IDENTIFIER.findall(code)
    if any(set(re.split(r"[_.]", name.lower())) & CONTROL_WORDS for name in names):
        return "control"
    return "datapath"


def group_of(settings, path):
    return next((group for pattern, group in settings["group_of_file"] if re.search(pattern, path)), None)


def test_of(settings, path, code, listed):
    group = group_of(settings, path)
    test = next((directed for pattern, directed in settings["directed_test"].get(group, [])
                 if re.search(pattern, code, re.IGNORECASE)), settings["default_test"][group])
    if test not in listed:
        fail(f"test {test} for {path} is not in the test lists")
    return test


# ---- Listed tests ----
# The acquisition engine's unit tests are listed one to a line. The
# tracker's lists build names in loops, so make expands them.
def listed_tests(name):
    if name == "acq":
        listed = set()
        for tests_mk in sorted((ROOT / "dv/unit").glob("*/tests.mk")):
            listed.update(re.findall(r"(?m)^[ \t]*TESTS[ \t]*\+=[ \t]*(\S+)", tests_mk.read_text()))
        return listed
    result = subprocess.run(["make", "-s", "--no-print-directory", "-C", str(ROOT), "print-tests"],
                            capture_output=True, text=True)
    if result.returncode != 0:
        fail(f"make print-tests failed: {result.stderr.strip()}")
    return {line.split()[0] for line in result.stdout.splitlines() if line.strip()}


# ---- Candidate lines ----
def candidates(name):
    settings = BLOCKS[name]
    listed = listed_tests(name)
    lines = []
    for unit in settings["units"]:
        for source in sorted((ROOT / settings["rtl"] / unit).glob("*.sv")):
            path = source.relative_to(ROOT).as_posix()
            if group_of(settings, path) is None:
                continue
            reset_depth = 0
            for number, text in enumerate(source.read_text().splitlines(), start=1):
                code = code_part(text)
                in_reset = reset_depth > 0
                for block in BLOCK.findall(code) if reset_depth else []:
                    reset_depth += 1 if block == "begin" else -1
                    if reset_depth == 0:
                        break
                if RESET_BRANCH.search(code):
                    reset_depth = 1
                if not code.strip() or SKIPPED.search(code) or "\t" in text:
                    continue
                operator, new_code = mutate(code)
                if operator is None or (in_reset and classify(path, code, by_folder=False) == "datapath"):
                    continue
                lines.append({"unit": unit, "file": path, "line": number, "class": classify(path, code),
                              "old": text.strip(), "new": (new_code + text[len(code):]).strip(),
                              "test": test_of(settings, path, code, listed)})
    return lines


# ---- Seats per unit ----
# A floor of one (two for a unit with one class only), then the rest by the
# highest-averages rule on the candidate counts
def apportion(units, counts, seats, minimum_of):
    given = {unit: min(counts[unit], minimum_of[unit]) for unit in units if counts.get(unit, 0)}
    if seats < sum(given.values()):
        fail(f"{seats} seats cannot give every unit its minimum")
    for _ in range(seats - sum(given.values())):
        open_units = [unit for unit in units if unit in given and given[unit] < counts[unit]]
        if not open_units:
            fail("too few candidate lines for the draw")
        best = max(open_units, key=lambda unit: (counts[unit] / (given[unit] + 1), -units.index(unit)))
        given[best] += 1
    return given


def shuf(items, count, source):
    if count == 0:
        return []
    result = subprocess.run(["bash", "-c", f"shuf -n {count} --random-source=<(yes {source})"],
                            input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.split()


# ---- Lines of earlier rows ----
# A row keeps the line number of its draw, and later edits move the line.
# Reverse blame from the commit of the row gives its number now, as the
# mutant run finds it, so a new row never lands on the line of an old one.
def line_now(table, table_line, file, line):
    def git(*arguments):
        return subprocess.run(["git", *arguments], cwd=ROOT, capture_output=True, text=True,
                              check=True).stdout
    head = git("rev-parse", "HEAD").strip()
    drawn = git("blame", "--porcelain", "-L", f"{table_line},{table_line}", "--", str(table)).split()[0]
    if drawn == head or set(drawn) == {"0"}:
        return line
    last, now = git("blame", "--porcelain", "--reverse", f"{drawn}..HEAD", "-L", f"{line},{line}",
                    "--", file).split()[:2]
    return int(now) if last == head else 0


# ---- Draw ----
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--block", choices=sorted(BLOCKS), default="acq")
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--datapath", type=int, default=15)
    parser.add_argument("--add-control", type=int, default=0)
    parser.add_argument("--add-datapath", type=int, default=0)
    arguments = parser.parse_args()
    settings = BLOCKS[arguments.block]
    units = settings["units"]
    name = settings["table"]

    # The first draw writes the table, and a later draw only adds rows.
    table = ROOT / name
    adding = bool(arguments.add_control or arguments.add_datapath)
    if table.exists() != adding:
        fail(f"{name} exists and only --add-control or --add-datapath may add rows" if table.exists()
             else f"{name} does not exist, so the first draw comes first")
    existing = []
    if adding:
        lines = table.read_text().splitlines()
        if lines[0].split("\t") != COLUMNS:
            fail(f"{name} does not start with the header {' '.join(COLUMNS)}")
        existing = [dict(zip(COLUMNS, line.split("\t"))) for line in lines[1:]]

    taken = {(row["file"], line) for index, row in enumerate(existing) for line in
             (int(row["line"]), line_now(name, index + 2, row["file"], int(row["line"])))}
    pool = [row for row in candidates(arguments.block) if (row["file"], row["line"]) not in taken]
    next_id = 1 + max((int(row["id"][1:]) for row in existing), default=0)
    source = f"{settings['source']}-{next_id}" if existing else settings["source"]
    wanted = {"control": arguments.add_control if adding else arguments.control,
              "datapath": arguments.add_datapath if adding else arguments.datapath}

    counts = {kind: {} for kind in wanted}
    for row in pool:
        counts[row["class"]][row["unit"]] = counts[row["class"]].get(row["unit"], 0) + 1
    minimum_of = {unit: 0 if adding else (1 if all(counts[kind].get(unit) for kind in wanted) else 2)
                  for unit in units}
    seats = {kind: apportion(units, counts[kind], wanted[kind], minimum_of) if wanted[kind] else {}
             for kind in wanted}

    drawn = []
    for unit in units:
        for kind in ("control", "datapath"):
            rows = [row for row in pool if row["unit"] == unit and row["class"] == kind]
            chosen = set(shuf([f"{row['file']}:{row['line']}" for row in rows], seats[kind].get(unit, 0), source))
            drawn += [row for row in rows if f"{row['file']}:{row['line']}" in chosen]

    table.parent.mkdir(parents=True, exist_ok=True)
    with table.open("a") as out:
        if not existing:
            out.write("\t".join(COLUMNS) + "\n")
        for offset, row in enumerate(drawn):
            row["id"] = f"{settings['prefix']}{next_id + offset:02d}"
            out.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")
    print(f"{len(drawn)} rows added to {name}")


if __name__ == "__main__":
    main()
