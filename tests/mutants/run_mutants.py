#!/usr/bin/env python3
"""Mutation run: applies each one-line fault of mutants.tsv to a copy of the tree, runs the
test named for it there and reports killed or survived. --candidates lists the statement
lines the faults were drawn from, with their class (control or datapath)."""
import argparse
import concurrent.futures
import pathlib
import re
import shutil
import subprocess
import sys

REPO = pathlib.Path(__file__).resolve().parents[2]
TABLE = REPO / "tests/mutants/mutants.tsv"
COLUMNS = ["id", "file", "line", "old", "new", "test", "result"]
PARALLEL_MUTANTS = 6
VERILATOR_JOBS = "2"
TEST_TIMEOUT_S = 600
TOP_DIGITS_DEFAULT = "12"
RUN_FLAGS = "+verilator+rand+reset+2"
# The requirements allow at most two waived survivors; each needs its reason in the table.
MAX_WAIVED = 2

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
            rows.append(("control" if control else "datapath", f"rtl/{name}", number, code))
    return rows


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
    shutil.copytree(REPO, dest, ignore=shutil.ignore_patterns(".git", "build"))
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


def run_test(tree, build, test):
    """Returns (setup_error, test_failed, fail_lines)."""
    make = ["make", "-s", "-C", str(tree), f"BUILD={build}"]
    match = re.fullmatch(r"top(?:@(\d+))?(?::(\w+))?", test)
    if match:
        digits = match.group(1) or TOP_DIGITS_DEFAULT
        binary = build / f"top/d{digits}/Vpundit_calc"
        code, out = run(make + [str(binary)], tree, build / "build.log")
        if code != 0:
            return "build failed" if code is not None else "build timed out", False, []
        command = [str(binary), RUN_FLAGS] + (["--test", match.group(2)] if match.group(2) else [])
    elif test in ("test-top", "test-alu", "test-scan"):
        if test == "test-top":
            code, out = run(make + ["top-build"], tree, build / "build.log")
            if code != 0:
                return "build failed" if code is not None else "build timed out", False, []
        command = make + [test]
    else:
        return f"unknown test {test!r}", False, []
    code, out = run(command, tree, build / "test.log")
    if code is None:
        return "test timed out", False, []
    if re.search(r"FAIL (alu DIGITS=\d+: build failed|scan\.build|top\.build)", out):
        return "build failed", False, []
    fails = [text for text in out.splitlines() if text.startswith("FAIL") or "Assertion" in text]
    if code != 0 and not fails:
        return f"exit code {code} with no FAIL line", False, []
    return None, code != 0, fails


# Equivalence proofs: the unit whose ports are compared, with the files it is read from.
EQY_UNITS = {"rtl/pcalc_alu_digit.sv": ("pcalc_alu", ["rtl/pcalc_pkg.sv", "rtl/pcalc_alu_digit.sv",
                                                  "rtl/pcalc_alu_prefix.sv", "rtl/pcalc_alu.sv"])}
EQY_DIGITS = ("3", "16")
# Internal names are hidden so that eqy compares the unit at its ports only: a mutant changes
# internal nets by design, and only the outputs must agree.
EQY_TEMPLATE = """[gold]
read_slang --top {top} -G DIGITS={digits} {gold}
prep -top {top}
flatten
rename -hide w:* i:* %d o:* %d
opt_clean -purge

[gate]
read_slang --top {top} -G DIGITS={digits} {gate}
prep -top {top}
flatten
rename -hide w:* i:* %d o:* %d
opt_clean -purge

[strategy sat]
use sat
depth 1
"""


def prove_equivalent(mutant, tree, build):
    if mutant["file"] not in EQY_UNITS:
        return f"no equivalence set-up for {mutant['file']}"
    top, files = EQY_UNITS[mutant["file"]]
    for digits in EQY_DIGITS:
        config = build / f"eqy_d{digits}.eqy"
        config.write_text(EQY_TEMPLATE.format(
            top=top, digits=digits, gold=" ".join(str(REPO / f) for f in files),
            gate=" ".join(str(tree / f) for f in files)))
        code, out = run(["eqy", "-f", config.name, "-d", f"eqy_d{digits}"], build,
                        build / f"eqy_d{digits}.log")
        if code != 0 or "Successfully proved designs equivalent" not in out:
            return f"eqy did not prove {top} equivalent at DIGITS={digits}"
    return None


def run_mutant(mutant, work):
    tree = work / mutant["id"] / "tree"
    build = work / mutant["id"] / "build"
    copy_tree(tree)
    if build.exists():
        shutil.rmtree(build)
    build.mkdir(parents=True)
    if not mutant["id"].startswith("baseline"):
        error = apply_fault(tree, mutant)
        if error:
            return mutant, "setup", error
    error, failed, fails = run_test(tree, build, mutant["test"])
    if error:
        return mutant, "setup", error
    if not failed and mutant.get("result", "").startswith("equivalent"):
        error = prove_equivalent(mutant, tree, build)
        if error:
            return mutant, "survived", error
        return mutant, "equivalent", "proved by eqy at DIGITS " + ", ".join(EQY_DIGITS)
    return mutant, "killed" if failed else "survived", fails[0][:160] if fails else ""


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--candidates", action="store_true")
    parser.add_argument("--work", default=str(REPO / "build/mutants"))
    parser.add_argument("--only", nargs="*", default=None, help="mutant ids to run")
    args = parser.parse_args()
    if args.candidates:
        for row in candidates():
            print("\t".join(str(field) for field in row))
        return 0
    work = pathlib.Path(args.work).resolve()
    mutants = [m for m in read_table() if args.only is None or m["id"] in args.only]
    # The unmutated tree must pass every test the table names, or no kill means anything.
    # One unmutated top-level binary runs every test, which covers each top:NAME.
    tests = sorted({"top" if m["test"].startswith("top:") else m["test"] for m in mutants})
    baselines = [{"id": f"baseline{index}", "test": test} for index, test in enumerate(tests)]
    with concurrent.futures.ThreadPoolExecutor(PARALLEL_MUTANTS) as pool:
        jobs = [pool.submit(run_mutant, m, work) for m in baselines + mutants]
        results = [job.result() for job in jobs]
    bad_baseline, survivors, setup = [], [], []
    counts = {"killed": 0, "equivalent": 0, "waived": 0}
    report = []
    for mutant, outcome, detail in results:
        if mutant["id"].startswith("baseline"):
            if outcome != "survived":
                bad_baseline.append(f"{mutant['test']} ({outcome}: {detail})")
            continue
        planned = mutant["result"].split(":")[0].strip()
        if outcome == "survived" and planned == "waived":
            outcome = "waived"
        if outcome in counts:
            counts[outcome] += 1
        elif outcome == "survived":
            survivors.append(mutant["id"])
        else:
            setup.append(f"{mutant['id']} ({detail})")
        report.append(f"{mutant['id']}\t{outcome}\t{mutant['test']}\t{detail}")
        verdict = "PASS" if outcome in counts else "FAIL"
        print(f"{verdict} mutants.{mutant['id']} {outcome} by {mutant['test']}"
              + (f": {detail}" if detail else ""))
    (work / "results.tsv").write_text("id\toutcome\ttest\tdetail\n" + "\n".join(report) + "\n")
    summary = (f"killed={counts['killed']}/{len(mutants)} waived={counts['waived']} "
               f"equivalent={counts['equivalent']}")
    problems = [f"baseline failed: {', '.join(bad_baseline)}"] if bad_baseline else []
    problems += [f"survived: {' '.join(survivors)}"] if survivors else []
    problems += [f"setup failed: {', '.join(setup)}"] if setup else []
    problems += [f"more than {MAX_WAIVED} waived"] if counts["waived"] > MAX_WAIVED else []
    if problems:
        print(f"FAIL mutants {summary} " + "; ".join(problems))
        return 1
    print(f"PASS mutants {summary}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
