#!/usr/bin/env python3
"""Draw mutant lines from one unit's or one file's committed RTL with shuf and add them to the table."""

import argparse
import csv
import hashlib
import random
import re
import subprocess
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
TABLE = REPO / "dv" / "mutants" / "mutants.csv"
COLUMNS = ["id", "file", "line", "old", "new", "unit", "kind", "test"]
HEADER = ("# Deliberate test bugs. Each row is a one-line fault that dv/mutants/run.py applies to a\n"
          "# copy of the tree in build/mutants, never to the product, and runs against its test.\n")
SEED = "tartu-lsl-mutants"

UNITS = ["ingress", "req_queue", "sched", "watchdog", "cc", "tracker", "flit_pack",
         "flit_unpack", "retry", "link_ctrl", "target", "csr"]

# Lines that carry no logic of their own
SKIP = re.compile(r"^\s*(input|output|inout|logic|wire|reg|bit|int|localparam|parameter|typedef|"
                  r"import|module|endmodule|end\b|begin\b|genvar|for\s*\(|always|`|\.|\)|\(|"
                  r"default\s*:|case\s*\(|unique|endcase|else\s*begin|function|endfunction|"
                  r"return|[a-z_]+\s*:\s*begin|#\(|[A-Z]\w*\s*=[^=])")
CONTROL_NAME = re.compile(r"valid|ready|state|_en\b|enable|flush|full|empty|grant|gnt|pop|push|"
                          r"last|credit|busy|stall|hold|active|sel|ack|nak|count|ptr|free|"
                          r"alloc|done|expired|req\b|take|issue|start|wait|accept|fire|_ok|blocked|room|"
                          r"match|hit|eligible")

# Fault operators, tried in a per-line shuffled order; the first that applies is used
def _swap(pattern, replacement):
    regex = re.compile(pattern)

    def apply(text):
        match = regex.search(text)
        if not match:
            return None
        return text[:match.start()] + replacement + text[match.end():]
    return apply


def _constant(text):
    match = re.search(r"\b(\d+)'([bd])(\d+)\b", text)
    if not match:
        return None
    width, base, value = int(match.group(1)), match.group(2), match.group(3)
    number = int(value, 2 if base == "b" else 10)
    changed = (number + 1) % (1 << width) if width < 64 else number + 1
    new = format(changed, "b").zfill(len(value)) if base == "b" else str(changed)
    return text[:match.start()] + f"{width}'{base}{new}" + text[match.end():]


def _invert(text):
    match = re.search(r"\bif \((.*)\) begin", text)
    if not match:
        return None
    return text[:match.start()] + f"if (!({match.group(1)})) begin" + text[match.end():]


def _drop_term(text):
    matches = list(re.finditer(r" (&&|\|\|) !?[\w.\[\]']+(?=[ );])", text))
    if not matches:
        return None
    last = matches[-1]
    return text[:last.start()] + text[last.end():]


OPERATORS = [
    ("eq_to_ne", _swap(r"==", "!=")),
    ("ne_to_eq", _swap(r"!=", "==")),
    ("and_to_or", _swap(r"&&", "||")),
    ("or_to_and", _swap(r"\|\|", "&&")),
    ("bitand_to_bitor", _swap(r"(?<= )&(?= )", "|")),
    ("bitor_to_bitand", _swap(r"(?<= )\|(?= )", "&")),
    ("add_to_sub", _swap(r"(?<= )\+(?= )", "-")),
    ("sub_to_add", _swap(r"(?<= )-(?= )", "+")),
    ("lt_to_le", _swap(r"(?<= )<(?= )", "<=")),
    ("gt_to_ge", _swap(r"(?<= )>(?= )", ">=")),
    ("ge_to_gt", _swap(r"(?<= )>=(?= )", ">")),
    ("constant_off_by_one", _constant),
    ("invert_condition", _invert),
    ("drop_term", _drop_term),
]


def unit_of(path):
    name = path.stem[len("tl_"):]
    matches = [unit for unit in UNITS if name == unit or name.startswith(unit + "_")]
    return max(matches, key=len) if matches else None


def committed(path):
    return subprocess.run(["git", "show", f"HEAD:{path.relative_to(REPO)}"], cwd=REPO,
                          capture_output=True, text=True, check=True).stdout


def unit_files(unit):
    names = subprocess.run(["git", "ls-tree", "--name-only", "HEAD", "rtl/"], cwd=REPO,
                           capture_output=True, text=True, check=True).stdout.split()
    files = []
    for path in sorted(REPO / name for name in names if re.match(r"rtl/tl_.*\.sv$", name)):
        if path.stem.endswith("_pkg") or path.stem == "tl_top":
            continue
        if unit_of(path) == unit:
            files.append(path)
    return files


def candidates(path):
    """(line number, text, kind) of every line that some operator can change."""
    found = []
    in_macro = 0
    for number, raw in enumerate(committed(path).splitlines(), 1):
        code = raw.split("//", 1)[0].rstrip()
        if in_macro > 0 or code.lstrip().startswith("`"):
            in_macro = max(in_macro, 0) + code.count("(") - code.count(")")
            continue
        if not code.strip() or SKIP.match(code) or "rst_ni" in code:
            continue
        if not any(apply(code) for _, apply in OPERATORS):
            continue
        parts = re.split(r"<=|(?<![=!<>])=(?!=)", code, maxsplit=1)
        target, value = (parts[0], parts[1]) if len(parts) == 2 else ("", code)
        decision = (re.search(r"\b(if|case)\b", code) or
                    re.search(r"\?|&&|\|\||1'b|==|!=|(?<= )[<>]=?(?= )", value))
        kind = "control" if decision or CONTROL_NAME.search(target) else "datapath"
        found.append((number, code, kind))
    return found


def taken_lines(rows):
    """Where each row's line stands now, found by its text nearest its number as run.py does."""
    taken = set()
    for row in rows:
        try:
            lines = committed(REPO / row["file"]).splitlines()
        except subprocess.CalledProcessError:
            continue
        matches = [index + 1 for index, line in enumerate(lines)
                   if line.split("//", 1)[0].strip() == row["old"]]
        number = min(matches, key=lambda index: abs(index - int(row["line"])), default=None)
        taken.add((row["file"], str(number or row["line"])))
    return taken


def random_source(path):
    """A fixed stream of bytes for shuf, so every draw can be repeated."""
    with open(path, "wb") as stream:
        for block in range(4096):
            stream.write(hashlib.sha256(f"{SEED}:{block}".encode()).digest())


def read_table():
    if not TABLE.exists():
        return []
    lines = [line for line in TABLE.read_text().splitlines() if not line.startswith("#")]
    return list(csv.DictReader(lines))


def write_table(rows):
    with open(TABLE, "w", newline="") as out:
        out.write(HEADER)
        writer = csv.DictWriter(out, fieldnames=COLUMNS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def line_range(text):
    first, _, last = text.partition("-")
    return int(first), int(last or first)


def wanted_kind(rows, pool, args):
    """The kind the drawn file or range lacks, else the one that keeps the table half and half."""
    if args.file:
        first, last = args.lines or (1, 1 << 30)
        have = {row["kind"] for row in rows
                if row["file"] == args.file and first <= int(row["line"]) <= last}
        lacking = [kind for kind in ("control", "datapath")
                   if kind not in have and any(entry.endswith("\t" + kind) for entry in pool)]
        if len(lacking) == 1:
            return lacking[0]
    controls = sum(row["kind"] == "control" for row in rows)
    return "control" if controls * 2 <= len(rows) else "datapath"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", choices=UNITS, help="the unit, needed unless --file names one")
    parser.add_argument("--file", help="draw from this RTL file only, e.g. rtl/tl_tracker_grant.sv")
    parser.add_argument("--lines", type=line_range, help="with --file, a line range such as 300-370")
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--test", required=True, help="the unit's test that should catch them")
    parser.add_argument("--source", default=str(REPO / "build" / "mutants" / "random_source"))
    args = parser.parse_args()

    if args.file:
        args.unit = args.unit or unit_of(REPO / args.file)
        files = [REPO / args.file]
    elif args.lines:
        parser.error("--lines needs --file")
    else:
        files = unit_files(args.unit) if args.unit else []
    if not args.unit:
        parser.error("--unit is needed for a file outside the units")

    rows = read_table()
    taken = taken_lines(rows)
    Path(args.source).parent.mkdir(parents=True, exist_ok=True)
    random_source(args.source)

    pool = []
    for path in files:
        relative = str(path.relative_to(REPO))
        for number, code, kind in candidates(path):
            if args.lines and not args.lines[0] <= number <= args.lines[1]:
                continue
            if (relative, str(number)) not in taken:
                pool.append(f"{relative}\t{number}\t{kind}")
    if not pool:
        raise SystemExit(f"no candidate lines for {args.file or args.unit}")

    shuffled = subprocess.run(["shuf", f"--random-source={args.source}"], input="\n".join(pool),
                              capture_output=True, text=True, check=True).stdout.splitlines()

    # Give a drawn file both kinds where it has them, and keep the table half and half
    added = 0
    for _ in range(args.count):
        want = wanted_kind(rows, shuffled, args)
        pick = next((entry for entry in shuffled if entry.endswith("\t" + want)), None)
        pick = pick or (shuffled[0] if shuffled else None)
        if pick is None:
            break
        shuffled.remove(pick)
        relative, number, kind = pick.split("\t")
        text = committed(REPO / relative).splitlines()[int(number) - 1].split("//", 1)[0]
        identity = max((int(row["id"][1:]) for row in rows), default=0) + 1
        order = random.Random(f"{SEED}:{identity}").sample(OPERATORS, len(OPERATORS))
        operator, new = next((name, apply(text)) for name, apply in order if apply(text))
        rows.append({"id": f"M{identity:02d}", "file": relative, "line": number,
                     "old": text.strip(), "new": new.strip(), "unit": args.unit, "kind": kind,
                     "test": args.test})
        added += 1
        print(f"M{identity:02d} {relative}:{number} {kind} {operator}: {new.strip()}")
    write_table(rows)
    return 0 if added == args.count else 1


if __name__ == "__main__":
    sys.exit(main())
