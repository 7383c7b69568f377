#!/usr/bin/env python3
"""Mutation run: applies each one-line fault of mutants.tsv to a copy of the tree, runs the
test named for it there and reports killed or survived, with the mechanism that caught it.
--candidates lists the statement lines the faults were drawn from, with their class (control
or datapath) and unit; --quotas prints how many faults each unit and class is drawn."""
import argparse
import concurrent.futures
import pathlib
import re
import shutil
import subprocess
import sys

REPO = pathlib.Path(__file__).resolve().parents[2]
TABLE = REPO / "tests/mutants/mutants.tsv"
COLUMNS = ["id", "file", "line", "old", "new", "test", "caught_by", "result"]
PARALLEL_MUTANTS = 6
VERILATOR_JOBS = "2"
TEST_TIMEOUT_S = 600
EQY_TIMEOUT_S = 1200
TOP_DIGITS_DEFAULT = "12"
RUN_FLAGS = "+verilator+rand+reset+2"
# The requirements allow at most two waived survivors; each needs its reason in the table.
MAX_WAIVED = 2
# Faults per class, and the mechanisms that count as the named test's own verdict.
PER_CLASS = 15
MECHANISMS = ("test comparison", "checker assertion", "RTL assertion", "watchdog")
# A test's failure text that says it waited for something that never came.
WATCHDOG_TEXT = re.compile(r"did not halt|no halt|no response|never|did not rise|did not resume|"
                           r"timed out|watchdog")
# A test's failure text that only relays an assertion message printed above it.
ASSERTION_RELAY = re.compile(r"bound SVA checker fired|a bound checker assertion fired")
ASSERTION_MESSAGE = re.compile(r"%Error: (\S+?):(\d+): Assertion failed")

# ---- candidate lines --------------------------------------------------------------------
SKIP_FIRST_WORDS = re.compile(
    r"^(module|import|parameter|localparam|input|output|inout|logic|typedef|function|"
    r"endfunction|endmodule|begin|end|endcase|endgenerate|always_ff|always_comb|`|\)|\.|"
    r"\$fatal|pcalc_\w+|op_e|cnt_e|next_e|cond_e|alu_op_e|result_src_e|RESULT_|\"|\d+,|"
    r"SCAN_DIV,|SCAN_DIV_M|DIGITS,|DIGITS_M|\(\* keep|[#(){};]+$|\}|\w+ u_\w+ \()")
CONTROL_FILES = {"pcalc_useq.sv", "pcalc_scan_tick.sv", "pcalc_sync2.sv", "pcalc_pstore.sv",
                 "pundit_calc.sv", "pcalc_wb_slave.sv", "pcalc_keypad.sv",
                 "pcalc_display.sv"}
# Datapath parts of the control files and control parts of the datapath files, as blocks
# (first line, last line, by pattern) or single lines (by pattern).
DATAPATH_BLOCKS = {"pcalc_keypad.sv": [(r"function .* key_code_of", r"endfunction")],
                   "pcalc_display.sv": [(r"function .* segments_of", r"endfunction")]}
DATAPATH_LINES = {"pcalc_display.sv": r"disp_codes_q <=|seg_q   <=",
                  "pcalc_wb_slave.sv": r"csr_word|read_word|wb_dat_o|wdata|rdata"}
CONTROL_BLOCKS = {"pcalc_alu.sv": [(r"result_src     = RESULT_SUM;", r"^  end$")],
                  "pcalc_exec.sv": [(r"alu_op = ALU_PASS;", r"^  end$")]}
CONTROL_LINES = {"pcalc_exec.sv": r"x_valid_q|we_a|we_b|\.we\b|\.take|issue\.issue|"
                                  r"x_flags_update|subx_kept"}


def block_lines(lines, blocks):
    inside = set()
    for start, stop in blocks:
        open_at = None
        for number, text in enumerate(lines, 1):
            if open_at is None and re.search(start, text):
                open_at = number
            elif open_at is not None and re.search(stop, text):
                inside.update(range(open_at, number + 1))
                break
    return inside


def candidates():
    rows = []
    for path in sorted((REPO / "rtl").glob("*.sv")):
        name = path.name
        if name == "pcalc_pkg.sv" or name.endswith("_if.sv"):
            continue
        lines = path.read_text().splitlines()
        to_datapath = block_lines(lines, DATAPATH_BLOCKS.get(name, []))
        to_control = block_lines(lines, CONTROL_BLOCKS.get(name, []))
        macro_only = False  # the ASAP7 macro branch, which no simulation compiles
        for number, text in enumerate(lines, 1):
            code = text.split("//")[0].strip()
            if code.startswith("`ifdef PCALC_ASAP7_MACROS") or code.startswith("`else"):
                macro_only = code.startswith("`ifdef")
            if (macro_only or not code or SKIP_FIRST_WORDS.match(code) or "genvar" in code
                    or re.search(r"begin : g", code) or code.startswith("default: ;")):
                continue
            control = name in CONTROL_FILES
            if number in to_datapath or re.search(DATAPATH_LINES.get(name, "^$"), code):
                control = False
            if number in to_control or re.search(CONTROL_LINES.get(name, "^$"), code):
                control = True
            rows.append(("control" if control else "datapath", unit_of(name), f"rtl/{name}",
                         number, code))
    return rows


def unit_of(name):
    """The ALU's cell and prefix tree are part of the ALU unit; every other file is a unit."""
    stem = name.removesuffix(".sv").removeprefix("pcalc_")
    return "alu" if stem.startswith("alu") else stem


def quotas(rows):
    """Per class: one fault for every unit with candidates of that class, the rest shared in
    proportion to the units' candidate counts by largest remainder, ties to the unit whose
    name sorts first. Fixed before the draw."""
    result = []
    for klass in ("control", "datapath"):
        counts = {}
        for row in rows:
            if row[0] == klass:
                counts[row[1]] = counts.get(row[1], 0) + 1
        spare = PER_CLASS - len(counts)
        total = sum(counts.values())
        shares = {unit: spare * count / total for unit, count in counts.items()}
        quota = {unit: 1 + int(share) for unit, share in shares.items()}
        left = PER_CLASS - sum(quota.values())
        by_remainder = sorted(counts, key=lambda unit: (-(shares[unit] - int(shares[unit])), unit))
        for unit in by_remainder[:left]:
            quota[unit] += 1
        result += [(klass, unit, quota[unit]) for unit in sorted(quota)]
    return result


# ---- mutation run -----------------------------------------------------------------------
def read_table():
    rows = []
    for text in TABLE.read_text().splitlines():
        if not text or text.startswith("#"):
            continue
        fields = text.split("\t")
        if fields[0] == "id":
            continue
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def copy_tree(dest):
    if dest.exists():
        shutil.rmtree(dest)
    # Build folders (build/ and any build-*/, where the copy itself may live) stay out, or a
    # copy made under one of them would hold itself.
    shutil.copytree(REPO, dest, ignore=shutil.ignore_patterns(".git", "build", "build-*"))
    # The machine is shared: each copy's Verilator builds use two jobs, not four.
    makefile = dest / "Makefile"
    makefile.write_text(makefile.read_text().replace("--build -j 4", f"--build -j {VERILATOR_JOBS}"))


def apply_fault(tree, mutant):
    path = tree / mutant["file"]
    lines = path.read_text().split("\n")
    index = int(mutant["line"]) - 1
    if index >= len(lines) or lines[index].strip() != mutant["old"]:
        found = index < len(lines) and lines[index].strip()
        return f"old text not at line {mutant['line']} (found: {found!r})"
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + mutant["new"]
    path.write_text("\n".join(lines))
    return None


def run(command, cwd, log):
    try:
        done = subprocess.run(command, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              text=True, timeout=TEST_TIMEOUT_S)
    except subprocess.TimeoutExpired as expired:
        log.write_text(str(expired.output or ""))
        return None, ""
    log.write_text(done.stdout)
    return done.returncode, done.stdout


def assertion_sources(out, tree):
    """The mechanism of each assertion message in a log: a bound checker's, an assertion
    written in the RTL, or a check the simulator adds by itself (unique and priority case),
    which is no verdict of the project's."""
    found = set()
    for match in ASSERTION_MESSAGE.finditer(out):
        name, line = pathlib.Path(match.group(1)).name, int(match.group(2))
        if (tree / "tests/checkers" / name).exists():
            found.add("checker assertion")
            continue
        rtl = tree / "rtl" / name
        text = rtl.read_text().splitlines()[line - 1] if rtl.exists() else ""
        found.add("RTL assertion" if re.search(r"\bassert\b", text) else "simulator check")
    return found


def verdict(out, code, tree):
    """(setup_error, mechanisms, first FAIL line) from a test's output and exit code."""
    fail_lines = [text for text in out.splitlines() if text.startswith("FAIL")]
    sources = assertion_sources(out, tree)
    mechanisms = set()
    for text in fail_lines:
        if re.search(r"build failed|FAIL (scan|top)\.build|no such test|no test ran|"
                     r"harness built for|no \+vectors", text):
            return f"set-up: {text[:120]}", set(), ""
        reasons = text.split(":", 1)[1] if ":" in text else text
        # Counted failures other than assertions (ALU mismatches, scan bench failures).
        counted = re.search(r"(\d+) mismatches|\((\d+) failures\)", reasons)
        if counted and int(counted.group(1) or counted.group(2)) > 0:
            mechanisms.add("test comparison")
        reasons = re.sub(r"\(\d+ failures\)|\d+ mismatches|\d+ assertion failures|\(\d+ more\)",
                         "", reasons)
        for reason in re.split(r";|\(|\)|,", reasons):
            reason = reason.strip()
            if not reason or re.fullmatch(r"DIGITS=\d+|[\w.= ]*\bPASS\b.*|\w+=\S+", reason):
                continue
            if ASSERTION_RELAY.search(reason) or "assertion" in reason:
                continue
            if WATCHDOG_TEXT.search(reason):
                mechanisms.add("watchdog")
            elif not counted:
                mechanisms.add("test comparison")
    if code != 0 or fail_lines:
        mechanisms |= sources & {"checker assertion", "RTL assertion"}
    if code != 0 and not mechanisms:
        if "simulator check" in sources:
            return None, {"simulator check only"}, fail_lines[0][:160] if fail_lines else ""
        return f"exit code {code} with no verdict of the test's", set(), ""
    return None, mechanisms, fail_lines[0][:160] if fail_lines else ""


def run_test(tree, build, test):
    """Returns (setup_error, mechanisms, first FAIL line); no mechanism means it passed."""
    make = ["make", "-s", "-C", str(tree), f"BUILD={build}"]
    match = re.fullmatch(r"top(?:@(\d+))?(?::(\w+))?", test)
    scan = re.fullmatch(r"scan:(\w+)", test)
    if match:
        digits = match.group(1) or TOP_DIGITS_DEFAULT
        binary = build / f"top/d{digits}/Vpundit_calc"
        code, out = run(make + [str(binary)], tree, build / "build.log")
        if code != 0:
            return "build failed" if code is not None else "build timed out", set(), ""
        command = [str(binary), RUN_FLAGS] + (["--test", match.group(2)] if match.group(2) else [])
    elif scan:
        command = make + ["test-scan", f"SCAN_UNIT_TESTS={scan.group(1)}"]
    elif test in ("test-top", "test-alu", "test-scan"):
        if test == "test-top":
            code, out = run(make + ["top-build"], tree, build / "build.log")
            if code != 0:
                return "build failed" if code is not None else "build timed out", set(), ""
        command = make + [test]
    else:
        return f"unknown test {test!r}", set(), ""
    code, out = run(command, tree, build / "test.log")
    if code is None:
        return "test timed out", set(), ""
    return verdict(out, code, tree)


# Equivalence proofs. "ports": the unit is compared at its ports only, every internal name
# hidden, for a combinational unit whose mutant changes internal nets only. "state": the unit
# (interface ports allowed at the top), flip-flop outputs kept by name so that eqy matches
# the state and proves each next-state and output cone from it, every other name hidden.
EXEC_FILES = ["rtl/pcalc_pkg.sv", "rtl/pcalc_issue_if.sv", "rtl/pcalc_rf_if.sv",
              "rtl/pcalc_key_if.sv", "rtl/pcalc_disp_if.sv", "rtl/pcalc_alu_digit.sv",
              "rtl/pcalc_alu_prefix.sv", "rtl/pcalc_alu.sv", "rtl/pcalc_exec.sv"]
EQY_UNITS = {"rtl/pcalc_alu_digit.sv": ("pcalc_alu", "ports",
                                        ["rtl/pcalc_pkg.sv", "rtl/pcalc_alu_digit.sv",
                                         "rtl/pcalc_alu_prefix.sv", "rtl/pcalc_alu.sv"]),
             "rtl/pcalc_exec.sv": ("pcalc_exec", "state", EXEC_FILES)}
EQY_DIGITS = ("3", "16")
EQY_HIDE = {"ports": "rename -hide w:* i:* %d o:* %d",
            "state": "memory_map\nflatten\nrename -hide w:* i:* %d o:* %d t:*dff* %co:+[Q] w:* %i %d"}
EQY_TEMPLATE = """[gold]
read_slang --allow-toplevel-iface-ports --top {top} -G DIGITS={digits} {gold}
prep -top {top}
flatten
{hide}
opt_clean -purge

[gate]
read_slang --allow-toplevel-iface-ports --top {top} -G DIGITS={digits} {gate}
prep -top {top}
flatten
{hide}
opt_clean -purge

[strategy sat]
use sat
depth 1
"""


def prove_equivalent(mutant, tree, build):
    if mutant["file"] not in EQY_UNITS:
        return f"no equivalence set-up for {mutant['file']}"
    top, style, files = EQY_UNITS[mutant["file"]]
    runs = []
    for digits in EQY_DIGITS:
        config = build / f"eqy_d{digits}.eqy"
        config.write_text(EQY_TEMPLATE.format(
            top=top, digits=digits, hide=EQY_HIDE[style],
            gold=" ".join(str(REPO / f) for f in files),
            gate=" ".join(str(tree / f) for f in files)))
        log = (build / f"eqy_d{digits}.log").open("w")
        runs.append((digits, log, subprocess.Popen(
            ["eqy", "-f", config.name, "-d", f"eqy_d{digits}"], cwd=build, stdout=log,
            stderr=subprocess.STDOUT)))
    failed = []
    for digits, log, process in runs:
        try:
            code = process.wait(timeout=EQY_TIMEOUT_S)
        except subprocess.TimeoutExpired:
            process.kill()
            code = None
        log.close()
        out = (build / f"eqy_d{digits}.log").read_text()
        if code != 0 or "Successfully proved designs equivalent" not in out:
            failed.append(digits)
    if failed:
        return f"eqy did not prove {top} equivalent at DIGITS={', '.join(failed)}"
    return None


def run_mutant(mutant, work):
    """Returns (mutant, outcome, mechanisms, detail)."""
    tree = work / mutant["id"] / "tree"
    build = work / mutant["id"] / "build"
    copy_tree(tree)
    if build.exists():
        shutil.rmtree(build)
    build.mkdir(parents=True)
    if not mutant["id"].startswith("baseline"):
        error = apply_fault(tree, mutant)
        if error:
            return mutant, "setup", set(), error
    error, mechanisms, first = run_test(tree, build, mutant["test"])
    if error:
        return mutant, "setup", set(), error
    counted = mechanisms & set(MECHANISMS)
    if counted:
        return mutant, "killed", counted, first
    if mutant.get("result", "").startswith("equivalent"):
        error = prove_equivalent(mutant, tree, build)
        if error:
            return mutant, "survived", set(), error
        return mutant, "equivalent", set(), "proved by eqy at DIGITS " + ", ".join(EQY_DIGITS)
    note = "only the simulator's own case check fired" if mechanisms else ""
    return mutant, "survived", set(), note


def primary(mechanisms):
    """The first of MECHANISMS that caught the mutant: the test's own comparison first."""
    return next((m for m in MECHANISMS if m in mechanisms), "")


def check_table(mutants):
    """The table's own rules, before anything runs."""
    problems = []
    waived = [m for m in mutants if m["result"].split(":")[0].strip() == "waived"]
    for mutant in mutants:
        planned, _, reason = mutant["result"].partition(":")
        if planned.strip() not in ("killed", "equivalent", "waived"):
            problems.append(f"{mutant['id']}: result {mutant['result']!r} is not killed, "
                            "equivalent or waived")
        if planned.strip() in ("equivalent", "waived") and not reason.strip():
            problems.append(f"{mutant['id']}: {planned.strip()} without a reason")
        if planned.strip() == "killed" and mutant.get("caught_by") not in MECHANISMS:
            problems.append(f"{mutant['id']}: caught_by {mutant.get('caught_by')!r} is not one of "
                            + ", ".join(MECHANISMS))
    if len(waived) > MAX_WAIVED:
        problems.append(f"{len(waived)} waived, more than {MAX_WAIVED}")
    return problems


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--candidates", action="store_true")
    parser.add_argument("--quotas", action="store_true")
    parser.add_argument("--work", default=str(REPO / "build/mutants"))
    parser.add_argument("--only", nargs="*", default=None, help="mutant ids to run")
    args = parser.parse_args()
    if args.candidates or args.quotas:
        rows = candidates() if args.candidates else quotas(candidates())
        for row in rows:
            print("\t".join(str(field) for field in row))
        return 0
    work = pathlib.Path(args.work).resolve()
    work.mkdir(parents=True, exist_ok=True)
    table = read_table()
    table_problems = check_table(table)
    if table_problems:
        for problem in table_problems:
            print(f"FAIL mutants.table {problem}")
        print("FAIL mutants: the table breaks its own rules")
        return 1
    mutants = [m for m in table if args.only is None or m["id"] in args.only]
    # The unmutated tree must pass every test the table names, or no kill means anything.
    # One unmutated top-level binary runs every test, which covers each top:NAME.
    tests = sorted({"top" if m["test"].startswith("top:") else m["test"] for m in mutants})
    baselines = [{"id": f"baseline{index}", "test": test} for index, test in enumerate(tests)]
    with concurrent.futures.ThreadPoolExecutor(PARALLEL_MUTANTS) as pool:
        jobs = [pool.submit(run_mutant, m, work) for m in baselines + mutants]
        results = [job.result() for job in jobs]
    bad_baseline, survivors, setup, mismatched = [], [], [], []
    counts = {"killed": 0, "equivalent": 0, "waived": 0}
    report = []
    for mutant, outcome, mechanisms, detail in results:
        if mutant["id"].startswith("baseline"):
            if outcome != "survived" or detail:
                bad_baseline.append(f"{mutant['test']} ({outcome}: {detail})")
            continue
        planned = mutant["result"].split(":")[0].strip()
        if outcome == "survived" and planned == "waived":
            outcome = "waived"
        caught = primary(mechanisms)
        if outcome in counts:
            counts[outcome] += 1
            if planned != outcome or (outcome == "killed" and caught != mutant["caught_by"]):
                mismatched.append(f"{mutant['id']} ({outcome} {caught}, table says {planned} "
                                  f"{mutant['caught_by']})")
        elif outcome == "survived":
            survivors.append(mutant["id"])
        else:
            setup.append(f"{mutant['id']} ({detail})")
        report.append(f"{mutant['id']}\t{outcome}\t{caught}\t{'+'.join(sorted(mechanisms))}\t"
                      f"{mutant['test']}\t{detail}")
        verdict_text = "PASS" if outcome in counts else "FAIL"
        print(f"{verdict_text} mutants.{mutant['id']} {outcome}"
              + (f" by {caught}" if caught else "") + f" in {mutant['test']}"
              + (f": {detail}" if detail else ""))
    (work / "results.tsv").write_text("id\toutcome\tcaught_by\tmechanisms\ttest\tdetail\n"
                                      + "\n".join(report) + "\n")
    summary = (f"killed={counts['killed']}/{len(mutants)} waived={counts['waived']} "
               f"equivalent={counts['equivalent']}")
    problems = [f"baseline failed: {', '.join(bad_baseline)}"] if bad_baseline else []
    problems += [f"survived: {' '.join(survivors)}"] if survivors else []
    problems += [f"setup failed: {', '.join(setup)}"] if setup else []
    problems += [f"differs from the table: {', '.join(mismatched)}"] if mismatched else []
    if problems:
        print(f"FAIL mutants {summary} " + "; ".join(problems))
        return 1
    print(f"PASS mutants {summary}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
