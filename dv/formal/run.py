#!/usr/bin/env python3
"""Run the SymbiYosys proofs in dv/formal and print one line per task."""
import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))

# Reduced include sets: name -> include file -> localparam values that differ from rtl/include.
SMALL_CONFIGS = {
    "include_ctx2": {"mch_defs.vh": {"MCH_CTX_NUM": 2, "MCH_CTX_W": 1}},
    "include_ctx4": {"mch_defs.vh": {"MCH_CTX_NUM": 4, "MCH_CTX_W": 2}},
    "include_ctx4_n4": {"mch_defs.vh": {"MCH_CTX_NUM": 4, "MCH_CTX_W": 2, "MCH_NLOG2_MIN": 2, "MCH_NLOG2_MAX": 3}},
    "include_symq4": {"mch_eqdm.vh": {"MCH_SYM_OUTQ_DEPTH": 4, "MCH_SYM_OUTQ_AW": 2}},
    "include_ctx4_hq8": {"mch_defs.vh": {"MCH_CTX_NUM": 4, "MCH_CTX_W": 2},
                         "mch_chest.vh": {"MCH_CHEST_HOLD_DEPTH": 8, "MCH_CHEST_HOLD_AW": 3}},
}

# sby file and its tasks, in the order they run. The bounded controller, reorder and last-stage
# tasks are covered by their unbounded ones, so they run only when named.
PROOFS = [
    ("ctrl_fifo.sby", ["depth3", "depth4", "depth8"]),
    ("fifo.sby", ["depth4", "depth8"]),
    ("ctrl.sby", ["prove_ctx4", "prove_ctx2"]),
    ("ctx_arb.sby", ["any_write", "spaced_write"]),
    ("ctrl_tail.sby", ["prove_ctx4", "prove_ctx2"]),
    ("ctrl_job.sby", ["prove_ctx2"]),
    ("reorder.sby", ["prove"]),
    ("symout.sby", ["prove", "drain", "drain_cover"]),
    ("chest.sby", ["prove", "cover"]),
    ("chest_setup.sby", ["prove"]),
    ("outp.sby", ["prove", "cover"]),
    ("dcor_div.sby", ["prove"]),
    ("dcor_bound.sby", ["prove", "lower"]),
    ("dcor_guard.sby", ["prove"]),
    ("spacing.sby", ["prove"]),
    ("spacing_ctrl.sby", ["prove_ctx4"]),
    ("derot.sby", ["prove"]),
    ("bbuf_read.sby", ["prove", "job"]),
    ("derot_flow.sby", ["prove"]),
    ("ioff.sby", ["prove"]),
    ("walk.sby", ["prove"]),
    ("walk_est.sby", ["prove"]),
    ("estimate.sby", ["prove"]),
    ("track_out.sby", ["prove"]),
    ("fft_delay.sby", ["flop1", "flop2", "flop16", "ram32", "ram64"]),
    ("fft.sby", ["prove"]),
    ("eqdm.sby", ["prove", "ready"]),
    ("reorder_time.sby", ["prove"]),
    ("chest_pass.sby", ["prove"]),
    ("dcor_arm.sby", ["prove"]),
    ("chest_snap.sby", ["bmc"]),
]
NAMED_ONLY = [
    ("ctx_arb.sby", ["bmc"]),
    ("ctrl_tail.sby", ["bmc_ctx4"]),
    ("ctrl.sby", ["bmc_ctx4", "bmc_ctx2"]),
    ("reorder.sby", ["bmc"]),
    ("symout.sby", ["bmc"]),
    ("dcor_bound.sby", ["spec_floor"]),
    ("spacing.sby", ["cover", "bmc"]),
    ("spacing_ctrl.sby", ["prove_ctx2"]),
    ("dcor_rearm.sby", ["bmc"]),
    ("dcor_guard.sby", ["bmc"]),
    ("bbuf_read.sby", ["cover", "bmc"]),
    ("ioff.sby", ["cover", "bmc"]),
    ("walk.sby", ["cover", "bmc"]),
    ("walk_est.sby", ["bmc"]),
    ("estimate.sby", ["bmc"]),
    ("ctrl_job.sby", ["bmc_ctx2"]),
    ("derot_flow.sby", ["bmc"]),
    ("track_out.sby", ["cover", "bmc"]),
    ("fft_delay.sby", ["bmc32"]),
    ("fft.sby", ["bmc"]),
    ("eqdm.sby", ["bmc", "bmc_stall"]),
    ("reorder_time.sby", ["bmc"]),
    ("dcor_arm.sby", ["bmc"]),
    ("chest_snap.sby", ["cover"]),
]


def write_small_includes(build):
    for name, values in SMALL_CONFIGS.items():
        target = os.path.join(build, name)
        shutil.rmtree(target, ignore_errors=True)
        shutil.copytree(os.path.join(ROOT, "rtl", "include"), target)
        for include, changes in values.items():
            path = os.path.join(target, include)
            text = open(path).read()
            for key, value in changes.items():
                text, count = re.subn(rf"(localparam integer {key} = )\d+;", rf"\g<1>{value};", text)
                if count != 1:
                    sys.exit(f"{key} not found once in {include}")
            open(path, "w").write(text)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "formal"))
    parser.add_argument("--timeout", type=int, default=600, help="seconds per task")
    parser.add_argument("-j", "--jobs", type=int, default=2, help="tasks run at once")
    parser.add_argument("names", nargs="*", help="sby files or file:task to run (default all)")
    args = parser.parse_args()
    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)
    # the sby files name this folder for the reduced include sets, whatever --build says
    write_small_includes(os.path.join(ROOT, "build", "formal"))

    selected = []
    runs = [(sby, tasks, False) for sby, tasks in PROOFS] + [(sby, tasks, True) for sby, tasks in NAMED_ONLY]
    for sby, tasks, named_only in runs:
        for task in tasks:
            label = f"{sby}:{task}"
            if named_only and label not in args.names:
                continue
            if args.names and label not in args.names and sby not in args.names:
                continue
            selected.append((sby, task))

    def run_task(sby, task):
        prefix = os.path.join(build, sby[:-4])
        start = time.time()
        # one work folder per task with its own status database: tasks of one sby file run at once, and
        # with --prefix they would share one database whose creation races
        command = ["sby", "-f", "-d", f"{prefix}_{task}", sby, task]
        # the solvers run in their own process group, so a time-out stops all of them
        process = subprocess.Popen(command, cwd=HERE, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                   text=True, start_new_session=True)
        try:
            output, _ = process.communicate(timeout=args.timeout)
            verdict = re.findall(r"DONE \((\w+), rc=\d+\)", output)
            status = verdict[-1] if verdict else f"ERROR rc={process.returncode}"
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGTERM)
            process.communicate()
            status = "TIMEOUT"
            output = ""
        return status, time.time() - start, f"{prefix}_{task}", output

    # tasks start in list order, and results print in that order
    failed = 0
    start = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_task, sby, task) for sby, task in selected]
        for (sby, task), future in zip(selected, futures):
            status, took, folder, output = future.result()
            # only a pass counts; a time-out or an undecided proof fails
            ok = status == "PASS"
            failed += not ok
            print(f"{'PASS' if ok else 'FAIL'}  {sby}:{task} ({status}, {took:.0f} s) {folder}", flush=True)
            if not ok and output:
                # the tail of sby's output says why, in the CI log too
                print("\n".join("    " + line for line in output.splitlines()[-15:]), flush=True)
    print(f"{len(selected) - failed} passed, {failed} failed, {time.time() - start:.0f} s")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
