#!/usr/bin/env python3
# Test runner

import argparse
import concurrent.futures
import fnmatch
import glob
import json
import os
import re
import subprocess
import sys
import time
import zlib

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
DV = os.path.join(ROOT, "dv")
CASES = os.path.join(DV, "tests", "cases")
KNOWN = os.path.join(DV, "tests", "known_issues.txt")
MODEL_CHECK = "model_selfcheck"

sys.path.insert(0, os.path.join(DV, "gen"))
sys.path.insert(0, os.path.join(DV, "model"))

PERF_LINE = re.compile(r"^\s*PERF\s+(\S+)\s+(\d+)\s*$")
TBCOUNT_LINE = re.compile(r"^\s*TBCOUNT\s+(\w+)\s+(\d+)\s*$")
TBCOUNT_KEYS = ("rd_busy", "rd_beats", "wr_beats", "range_beats", "range_first", "range_last",
                "cycles")


def load_known():
    """Known issues by case name. An entry marked [limit] covers only the array-enable
    limit, so the case still fails on any other problem."""
    known = {}
    if os.path.exists(KNOWN):
        with open(KNOWN) as handle:
            for line in handle:
                line = line.strip()
                if not line or line.startswith("#"):
                    continue
                name, _, reason = line.partition(" ")
                reason = reason.strip()
                scope = None
                if reason.startswith("[limit]"):
                    scope = "limit"
                    reason = reason[len("[limit]"):].strip()
                known[name] = (scope, reason or "no reason given")
    return known


def is_known(result, known):
    """Whether a failed case is covered by its known-issue entry."""
    if result["name"] not in known:
        return False
    scope, _ = known[result["name"]]
    return scope is None or result.get("limit_only", False)


def load_cases():
    cases = {}
    for path in sorted(glob.glob(os.path.join(CASES, "*.json"))):
        with open(path) as handle:
            case = json.load(handle)
        name = os.path.splitext(os.path.basename(path))[0]
        case["name"] = name
        cases[name] = case
    return cases


def select(cases, names, tags, exclude):
    chosen = []
    for name, case in cases.items():
        case_tags = set(case.get("tags", []))
        if names and not any(fnmatch.fnmatchcase(name, pattern) for pattern in names):
            continue
        if tags and not case_tags & set(tags):
            continue
        if exclude and case_tags & set(exclude):
            continue
        chosen.append(name)
    return chosen


# Log parsing and figures

def parse_log(text):
    perf = {}
    counts = []
    current = {}
    passed = failed = False
    reasons = []
    for line in text.splitlines():
        if line.startswith("TB PASS"):
            passed = True
        elif line.startswith("TB FAIL"):
            failed = True
            reasons.append(line.strip())
        match = PERF_LINE.match(line)
        if match:
            perf[match.group(1)] = int(match.group(2))
            continue
        match = TBCOUNT_LINE.match(line)
        if match:
            current[match.group(1)] = int(match.group(2))
            if all(key in current for key in TBCOUNT_KEYS):
                counts.append(current)
                current = {}
    return passed, failed, reasons, perf, counts


def ratio(numerator, denominator):
    if denominator == 0:
        raise ValueError("division by a zero counter")
    return numerator / denominator


def weight_stream(target, counter, counts, weight_range):
    """Return (met, text) for the weight-wait figures of one batch."""
    label = target["batch"]
    end = counts.get(label + ".end")
    if end is None or weight_range is None:
        raise KeyError("missing testbench weight count for %s" % label)
    wait, mac, comb = counter("WEIGHT_WAIT"), counter("MAC_CYCLES"), counter("COMB_CYCLES")
    weight_bytes = counter("RD_BYTES_WEIGHT")
    beats = end["range_beats"]
    span = end["range_last"] - end["range_first"] + 1 if beats else 0
    value = ratio(wait, mac)
    text = ("WEIGHT_WAIT %d of MAC_CYCLES %d (%.1f%%), COMB_CYCLES %d (%.2f x MAC), "
            "%.3f weight beats per combination cycle, testbench %d matrix beats in %d cycles "
            "(%.3f per cycle)" % (wait, mac, 100 * value, comb, ratio(comb, mac),
                                   ratio(weight_bytes, 64 * comb), beats, span,
                                   ratio(beats, span) if span else 0.0))
    problems = []

    # Counter consistency and the testbench's own weight count
    if mac + wait > comb:
        problems.append("MAC_CYCLES + WEIGHT_WAIT above COMB_CYCLES")
    if 64 * beats > weight_bytes:
        problems.append("testbench counted %d matrix beats, RD_BYTES_WEIGHT %d bytes" % (
            beats, weight_bytes))
    if beats < weight_range["beats"]:
        problems.append("%d matrix beats read, the matrix has %d" % (beats,
                                                                     weight_range["beats"]))
    if target["figure"] == "weight_wait":
        met = value <= target["max"]
        text = "weight wait of %s: %s, target at most %.0f%%" % (label, text,
                                                                 100 * target["max"])
    else:
        # With weights slower than the array, the wait must cover most of the
        # weight stream's span beyond the MAC cycles, or the counter is not live
        floor = (span - mac) // 2
        met = span > 2 * mac and wait >= floor
        text = "weight wait counter of %s with weights throttled: %s, needs a span above " \
            "2 x MAC_CYCLES and WEIGHT_WAIT at least %d" % (label, text, floor)
    if problems:
        text += "; " + "; ".join(problems)
    return met and not problems, text


def evaluate_target(target, perf, manifest, counts):
    """Return (met, text) for one performance target."""
    figure = target["figure"]
    label = target["batch"]

    def counter(name, which=label):
        key = "%s.%s" % (which, name)
        if key not in perf:
            raise KeyError("missing PERF %s" % key)
        return perf[key]

    if figure in ("weight_wait", "weight_wait_live"):
        return weight_stream(target, counter, counts,
                             manifest.get("weight_ranges", {}).get(label))
    if figure == "lane_utilization":
        value = ratio(counter("LANE_BUSY"), 256 * counter("AGG_CYCLES"))
        hits, misses = counter("WINDOW_HITS"), counter("WINDOW_MISSES")
        extra = ", window hit rate %.1f%%" % (100 * ratio(hits, hits + misses)) \
            if hits + misses else ", no window requests"
    elif figure == "read_busy":
        value = ratio(counter("RD_BUSY"), counter("AGG_CYCLES"))
        hits, misses = counter("WINDOW_HITS"), counter("WINDOW_MISSES")
        extra = ", window misses %d of %d" % (misses, hits + misses)
    elif figure == "feature_bytes":
        reference = target["reference"]
        value = ratio(counter("RD_BYTES_GATHER"), counter("RD_BYTES_GATHER", reference))
        extra = " (%d of %d bytes)" % (counter("RD_BYTES_GATHER"),
                                        counter("RD_BYTES_GATHER", reference))
    else:
        raise ValueError("unknown figure %s" % figure)
    met = True
    bounds = []
    if "min" in target:
        met = met and value >= target["min"]
        bounds.append("at least %.0f%%" % (100 * target["min"]))
    if "max" in target:
        met = met and value <= target["max"]
        bounds.append("at most %.0f%%" % (100 * target["max"]))
    text = "%s of %s: %.1f%%%s" % (figure.replace("_", " "), label, 100 * value, extra)
    if bounds:
        text += ", target %s" % " and ".join(bounds)
    return met, text


def array_enable(batch, perf):
    """Return (met, text, problems) for the array-enable limit of a batch, the model's MAC
    cycles plus 64 for each 32x32 tile that the model counts. MAC_CYCLES must equal the
    model's count when every job of the batch ran in full. A batch with a stopped job gets
    the most tiles that the job may have started and their MAC cycles, the largest count
    the model allows, and MAC_CYCLES must not exceed it."""
    label = batch["label"]
    array = perf.get(label + ".ARRAY_CYCLES")
    mac = perf.get(label + ".MAC_CYCLES")
    if array is None or mac is None:
        raise KeyError("missing PERF lines for %s" % label)
    tiles = batch["array_tiles"]
    model_mac = batch["mac_cycles"]
    limit = model_mac + 64 * tiles
    count = "%d tile%s" % (tiles, "" if tiles == 1 else "s")
    problems = []
    if batch["array_exact"]:
        count += ", model MAC cycles %d (D_IN x tiles)" % model_mac
        if mac != model_mac:
            problems.append("MAC_CYCLES of %s is %d, the model counts %d" % (label, mac,
                                                                            model_mac))
    else:
        count = "at most %s and %d MAC cycles, the model's largest count (a job stopped)" % (
            count, model_mac)
        if mac > model_mac:
            problems.append("MAC_CYCLES of %s is %d, above the model's largest count %d" % (
                label, mac, model_mac))
    met = array <= limit
    text = "array enable of %s: ARRAY_CYCLES %d, MAC_CYCLES %d, %s, limit %d" % (
        label, array, mac, count, limit)
    if not met:
        text += ", %d over" % (array - limit)
    return met, text, problems


def cross_check(batch, perf, counts_by_label):
    """Counters against the testbench's own counts for a batch without errors."""
    label = batch["label"]
    start = counts_by_label.get(label + ".start")
    end = counts_by_label.get(label + ".end")
    if start is None or end is None:
        return ["missing TBCOUNT lines for %s" % label]
    delta = {key: end[key] - start[key] for key in TBCOUNT_KEYS}

    def counter(name):
        return perf.get("%s.%s" % (label, name))

    problems = []
    names = ["RD_BUSY", "RD_BYTES_DESC", "RD_BYTES_EDGE", "RD_BYTES_GATHER", "RD_BYTES_WEIGHT",
             "WR_BYTES", "AGG_CYCLES", "COMB_CYCLES"]
    if any(counter(name) is None for name in names):
        return ["missing PERF lines for %s" % label]
    if counter("RD_BUSY") != delta["rd_busy"]:
        problems.append("%s RD_BUSY %d, testbench %d" % (label, counter("RD_BUSY"),
                                                          delta["rd_busy"]))
    read_bytes = sum(counter(n) for n in names[1:5])
    if read_bytes != 64 * delta["rd_beats"]:
        problems.append("%s RD_BYTES total %d, testbench %d beats" % (label, read_bytes,
                                                                      delta["rd_beats"]))
    if counter("WR_BYTES") != 64 * delta["wr_beats"]:
        problems.append("%s WR_BYTES %d, testbench %d beats" % (label, counter("WR_BYTES"),
                                                                 delta["wr_beats"]))
    jobs = len(batch["outcomes"])
    if counter("AGG_CYCLES") == 0:
        problems.append("%s AGG_CYCLES is zero after %d jobs" % (label, jobs))
    if counter("RD_BYTES_DESC") < 192 * jobs:
        problems.append("%s RD_BYTES_DESC %d is below three beats per descriptor" % (
            label, counter("RD_BYTES_DESC")))
    if counter("WR_BYTES") < 64 * jobs:
        problems.append("%s WR_BYTES %d is below one status beat per job" % (
            label, counter("WR_BYTES")))
    for name in ("AGG_CYCLES", "COMB_CYCLES"):
        if counter(name) > delta["cycles"]:
            problems.append("%s %s %d above %d elapsed cycles" % (label, name, counter(name),
                                                                   delta["cycles"]))
    return problems


def batch_checks(manifest, perf, counts_by_label, passed, notes):
    """Counter checks and the array-enable limit of every batch; returns the problems."""
    problems = []
    for batch in manifest["batches"]:
        label = batch["label"]
        if batch.get("reset"):
            notes.append("array enable of %s not checked: the block reset clears the "
                         "counters" % label)
            continue
        if batch.get("counters_cleared"):
            notes.append("array enable and counters of %s not checked against the model: "
                         "the counters were cleared while its first job ran" % label)
            continue
        agg = perf.get(label + ".AGG_CYCLES")
        comb = perf.get(label + ".COMB_CYCLES")
        if agg is None or comb is None:
            if passed:
                problems.append("missing PERF lines for %s" % label)
            continue
        notes.append("%s: aggregation %d cycles, combination %d cycles" % (label, agg, comb))
        if batch["clean"] and passed:
            problems += cross_check(batch, perf, counts_by_label)
        try:
            met, text, mac_problems = array_enable(batch, perf)
        except KeyError as error:
            problems.append("array enable of %s cannot be computed: %s" % (label, error))
            continue
        notes.append("%s: %s" % ("limit met" if met else "LIMIT EXCEEDED", text))
        problems += mac_problems
        if not met:
            problems.append("limit exceeded: %s" % text)
    return problems


# Running one case

def state_seed(name):
    """Nonzero start-state seed that stays the same for a case name."""
    return zlib.crc32(name.encode()) % 0x7FFFFFFF + 1


def simulate(name, case, args, outdir, manifest, variable, result):
    """Run the testbench on a built case. Returns the log, the problems found and whether
    the log has its pass line, or no log when the run could not start or timed out."""
    sim_cmd = os.environ.get(variable)
    if not sim_cmd:
        result["reason"] = "%s is not set, the simulation cannot run" % variable
        return None, [], False
    # Give each case its own start state where the command takes a seed
    if "{seed}" in sim_cmd:
        seed = state_seed(name)
        sim_cmd = sim_cmd.replace("{seed}", str(seed))
        result["notes"].append("random start state, seed %d" % seed)
    script = os.path.abspath(os.path.join(outdir, "script.txt"))
    command = "%s +SCRIPT=%s +MAX_CYCLES=%d" % (sim_cmd, script, manifest["max_cycles"])
    # Plusargs of the case, such as a checker's demand for a corner case
    for plusarg in case.get("plusargs", []):
        command += " +%s" % plusarg
    log_path = os.path.join(outdir, "sim.log")
    try:
        run = subprocess.run(command, shell=True, cwd=outdir, stdout=subprocess.PIPE,
                             stderr=subprocess.STDOUT, timeout=case.get("wall_timeout",
                                                                          args.timeout))
        text = run.stdout.decode(errors="replace")
        code = run.returncode
    except subprocess.TimeoutExpired as error:
        text = (error.stdout or b"").decode(errors="replace")
        code = None
    with open(log_path, "w") as handle:
        handle.write(text)
    passed, failed, reasons = parse_log(text)[:3]
    if code is None:
        result["reason"] = "wall-clock time-out after %d s" % case.get("wall_timeout",
                                                                      args.timeout)
        return None, [], False
    problems = []
    if failed:
        problems.append("; ".join(reasons[:3]))
    if not passed:
        lines = [line.strip() for line in text.splitlines() if line.strip()]
        problems.append("no TB PASS line" + (", log ends with: %s" % lines[-1][:200]
                                              if lines and not failed else ""))
    if code != 0:
        problems.append("simulator exit code %d" % code)
    return text, problems, passed


def run_case(name, case, args):
    if case.get("suite") == "subgraph":
        return run_subgraph_case(name, case, args)
    import build_case
    import system_case

    # A system case runs the GNN engine's batch checks on its layers
    builder, sim_variable = build_case.CaseBuilder, "SIM_CMD"
    if case.get("suite") == "system":
        builder, sim_variable = system_case.SystemCaseBuilder, "SYSTEM_SIM_CMD"
    outdir = os.path.join(args.build, name)
    result = {"name": name, "notes": [], "status": "FAIL", "reason": ""}
    started = time.time()
    try:
        manifest = builder(case, outdir).build()
    except Exception as error:  # generation failures are reported, never skipped
        result["reason"] = "generation failed: %s: %s" % (type(error).__name__, error)
        return result
    result["notes"].append("generated %d batches, %d initial beats (%.1f s)" % (
        len(manifest["batches"]), manifest["init_beats"], time.time() - started))
    result["notes"] += manifest.get("notes", [])
    if args.gen_only:
        result["status"] = "GENERATED"
        return result
    text, problems, passed = simulate(name, case, args, outdir, manifest, sim_variable, result)
    if text is None:
        return result
    perf, counts = parse_log(text)[3:]

    # Per-batch figures and cross-checks
    labels = manifest["tbcount_labels"]
    counts_by_label = dict(zip(labels, counts))
    if passed and len(counts) != len(labels):
        problems.append("expected %d TBCOUNT groups, found %d" % (len(labels), len(counts)))
    problems += batch_checks(manifest, perf, counts_by_label, passed, result["notes"])
    for target in manifest["targets"]:
        try:
            met, text = evaluate_target(target, perf, manifest, counts_by_label)
        except (KeyError, ValueError) as error:
            met, text = False, "%s of %s cannot be computed: %s" % (
                target["figure"], target["batch"], error)
        enforce = target.get("enforce", True)
        result["notes"].append("%s: %s%s" % ("target met" if met else "TARGET MISSED", text,
                                             "" if enforce else " (reported only)"))
        if not met and enforce:
            problems.append("target missed: %s" % text)
    if problems:
        result["reason"] = "; ".join(problems)
        result["limit_only"] = all(p.startswith("limit exceeded: ") for p in problems)
    else:
        result["status"] = "PASS"
    result["seconds"] = time.time() - started
    return result


def subgraph_figures(label, perf):
    """Text of the figures of one batch window, and the figures by name."""
    def counter(name):
        key = "%s.%s" % (label, name)
        if key not in perf:
            raise KeyError("missing PERF %s" % key)
        return perf[key]

    span = counter("SPAN_CYCLES")
    figures = {"id_use": ratio(counter("ID_USE"), 64 * span),
               "lookup_share": ratio(counter("SPAN_LOOKUPS"), span),
               "limit_use": ratio(counter("LIMIT_USE"), 64 * span)}
    text = "%s: ID_USE/(64 SPAN_CYCLES) %.1f%%, SPAN_LOOKUPS/SPAN_CYCLES %.1f%%, " \
        "LIMIT_USE/(64 SPAN_CYCLES) %.1f%% over %d span cycles, %d lookups" % (
            label, 100 * figures["id_use"], 100 * figures["lookup_share"],
            100 * figures["limit_use"], span, counter("LOOKUPS"))
    return text, figures


def run_subgraph_case(name, case, args):
    import build_subgraph_case

    outdir = os.path.join(args.build, name)
    result = {"name": name, "notes": [], "status": "FAIL", "reason": ""}
    started = time.time()
    try:
        manifest = build_subgraph_case.SubgraphCaseBuilder(case, outdir).build()
    except Exception as error:  # generation failures are reported, never skipped
        result["reason"] = "generation failed: %s: %s" % (type(error).__name__, error)
        return result
    result["notes"].append("generated %d batches, %d initial beats (%.1f s)" % (
        len(manifest["batches"]), manifest["init_beats"], time.time() - started))
    for batch in manifest["batches"]:
        if batch["code"]:
            result["notes"].append("%s: error %d, client %d, hop %d, address %s%s" % (
                batch["label"], batch["code"], batch["client"], batch["hop"],
                batch["address"], " (or another listed outcome)" if batch["choices"] else ""))
    if args.gen_only:
        result["status"] = "GENERATED"
        return result
    text, problems, passed = simulate(name, case, args, outdir, manifest, "SUBGRAPH_SIM_CMD",
                                      result)
    if text is None:
        return result
    perf = parse_log(text)[3]

    # Figures of every batch window, and the targets
    windows = sorted({key.rsplit(".", 1)[0] for key in perf if key.endswith(".SPAN_CYCLES")})
    for label in windows:
        if perf.get(label + ".SPAN_CYCLES"):
            result["notes"].append(subgraph_figures(label, perf)[0])
    for key in sorted(perf):
        if key.endswith(".BATCH_CYCLES"):
            result["notes"].append("%s: %d batch cycles in its status record" % (
                key.rsplit(".", 1)[0], perf[key]))
    for target in manifest["targets"]:
        label = target["batch"]
        try:
            if target["figure"] == "batch_cycles":
                value = perf["%s.BATCH_CYCLES" % label]
                result["notes"].append("batch latency of %s: %d cycles (reported)" % (
                    label, value))
                continue
            text_figures, figures = subgraph_figures(label, perf)
            value = figures[target["figure"]]
        except (KeyError, ValueError) as error:
            problems.append("%s of %s cannot be computed: %s" % (target["figure"], label,
                                                                   error))
            continue
        met = value >= target["min"] if "min" in target else True
        result["notes"].append("%s: %s of %s %.1f%%, target at least %.0f%%" % (
            "target met" if met else "TARGET MISSED", target["figure"].replace("_", " "),
            label, 100 * value, 100 * target.get("min", 0)))
        if not met:
            problems.append("target missed: %s of %s %.1f%%" % (target["figure"], label,
                                                                100 * value))
    if problems:
        result["reason"] = "; ".join(problems)
    else:
        result["status"] = "PASS"
    result["seconds"] = time.time() - started
    return result


def run_model_check():
    started = time.time()
    scripts = ("test_gna_model.py", "test_gna_subgraph_model.py")
    runs = [subprocess.Popen([sys.executable, os.path.join(DV, "model", script)],
                             stdout=subprocess.PIPE, stderr=subprocess.STDOUT)
            for script in scripts]
    notes = []
    failed = []
    for script, run in zip(scripts, runs):
        text = run.communicate()[0].decode(errors="replace")
        notes += text.strip().splitlines()
        last = text.strip().splitlines()[-1:] or [""]
        if run.returncode != 0 or "self-checks passed" not in last[0]:
            failed.append("%s (exit %d)" % (script, run.returncode))
    result = {"name": MODEL_CHECK, "notes": notes, "reason": "",
              "seconds": time.time() - started}
    if failed:
        result["status"] = "FAIL"
        result["reason"] = "model self-check failed: " + ", ".join(failed)
    else:
        result["status"] = "PASS"
    return result


def main():
    parser = argparse.ArgumentParser(description="Generate, simulate and check test cases")
    parser.add_argument("cases", nargs="*", help="case names or glob patterns")
    parser.add_argument("--all", action="store_true", help="run every case (the default)")
    parser.add_argument("--tag", action="append", default=[], help="run cases with this tag")
    parser.add_argument("--exclude-tag", action="append", default=[],
                        help="skip cases with this tag")
    parser.add_argument("--list", action="store_true", help="list the selected cases")
    parser.add_argument("--gen-only", action="store_true",
                        help="generate the selected cases without simulating")
    parser.add_argument("--no-model-check", action="store_true",
                        help="do not run the model self-checks first")
    parser.add_argument("-j", "--jobs", type=int, default=1, help="cases run in parallel")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "tests"),
                        help="build folder")
    parser.add_argument("--timeout", type=int, default=1800,
                        help="wall-clock limit of one simulation in seconds")
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)

    cases = load_cases()
    if args.all and (args.cases or args.tag):
        parser.error("--all cannot be combined with case names or tags")
    names = select(cases, args.cases, args.tag, args.exclude_tag)
    if args.list:
        for name in names:
            print("%-32s %s" % (name, ",".join(cases[name].get("tags", []))))
        return 0
    if not names and not args.cases and not args.tag:
        print("no cases found in %s" % CASES)
        return 1
    if args.cases and not names:
        print("no case matches %s" % " ".join(args.cases))
        return 1
    known = load_known()
    results = []
    total = len(names) + (0 if args.no_model_check else 1)
    done = 0

    def report(result):
        nonlocal done
        done += 1
        status = result["status"]
        if status == "FAIL" and is_known(result, known):
            status = "KNOWN"
        elif status == "PASS" and result["name"] in known:
            status = "PASS (listed as a known issue)"
        result["shown"] = status
        seconds = result.get("seconds")
        print("[%d/%d] %-32s %s%s" % (done, total, result["name"], status,
                                      " (%.1f s)" % seconds if seconds else ""), flush=True)
        for note in result["notes"]:
            print("        %s" % note)
        if result["reason"]:
            print("        reason: %s" % result["reason"])
        if status == "KNOWN":
            print("        known issue: %s" % known[result["name"]][1])
        elif status == "FAIL" and result["name"] in known:
            print("        known issue covers only the array-enable limit: %s" %
                  known[result["name"]][1])
        results.append(result)

    print("running %d cases%s" % (len(names), "" if args.no_model_check
                                  else " after the model self-checks"), flush=True)
    if not args.no_model_check:
        report(run_model_check())
    if args.jobs > 1:
        with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
            futures = [pool.submit(run_case, name, cases[name], args) for name in names]
            for future in concurrent.futures.as_completed(futures):
                report(future.result())
    else:
        for name in names:
            print("generating and running %s" % name, flush=True)
            report(run_case(name, cases[name], args))

    if args.gen_only:
        generated = sum(1 for r in results if r["status"] == "GENERATED")
        failed = sum(1 for r in results if r["status"] == "FAIL")
        print("%d generated, %d failed" % (generated, failed))
        return 1 if failed else 0
    passed = sum(1 for r in results if r["status"] == "PASS")
    failed = len(results) - passed
    unexpected = [r for r in results if r["status"] != "PASS" and not is_known(r, known)]
    known_failed = [r for r in results if r["status"] != "PASS" and is_known(r, known)]
    if known_failed:
        print("known issues: %s" % ", ".join(r["name"] for r in known_failed))
    if unexpected:
        print("unexpected failures: %s" % ", ".join(r["name"] for r in unexpected))
    print("%d passed, %d failed" % (passed, failed))
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
