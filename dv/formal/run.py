#!/usr/bin/env python3
"""Run every SymbiYosys task in dv/formal and fail unless each one ends as expected."""

import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
FORMAL = ROOT / "dv" / "formal"
BUILD = ROOT / "build" / "formal"

# A task that has not finished in this time counts as failed
TASK_TIMEOUT = 3600

# Induction tasks check their mutants by BMC to this depth, so a catch is a real trace
MUTANT_BMC_DEPTH = 12

# Mutants of the RTL, each of which a named task must catch: job, task, file, old, new
MUTANTS = [
    ("amb_commit_ctrl", "queue", "rtl/amb_commit_ctrl.v",
     "cc_push_slot = cc_q_count - {{(COUNT_W - 1) {1'b0}}, cc_pop};",
     "cc_push_slot = cc_q_count;"),
    ("amb_commit_ctrl", "queue", "rtl/amb_commit_ctrl.v",
     "cc_next_oid <= cc_push_oid + 1'b1;",
     "cc_next_oid <= cc_push_oid;"),
    ("amb_commit_ctrl", "queue", "rtl/amb_commit_ctrl.v",
     "cc_ev_check_failed <= cc_drop_failed && (cc_q_policy[0] == AMB_POL_WAIT);",
     "cc_ev_check_failed <= cc_drop_failed && (cc_q_policy[0] == AMB_POL_POISON);"),
    ("amb_commit_ctrl", "fields", "rtl/amb_commit_ctrl.v",
     "cc_q_price[entry] <= cc_q_price[entry+1];",
     "cc_q_price[entry] <= cc_q_price[entry];"),
    ("amb_commit_ctrl", "progress", "rtl/amb_commit_ctrl.v",
     "wire cc_head_cleared = (cc_q_policy[0] == AMB_POL_POISON) || cc_q_known[0];",
     "wire cc_head_cleared = cc_q_known[0];"),
    ("amb_regs", "prove", "rtl/amb_regs.v",
     "& ~rg_old_start &\n      ~cc_bank_busy[rg_old_bank];",
     "& ~rg_old_start;"),
    ("amb_regs", "prove", "rtl/amb_regs.v",
     "wire rg_swap_refuse = ta_busy | rg_swap_pending_q;",
     "wire rg_swap_refuse = rg_swap_pending_q;"),
    ("amb_table_access", "prove", "rtl/amb_table_access.v",
     "wire ta_wr_ok = rg_tbl_wr & ~ta_busy;",
     "wire ta_wr_ok = rg_tbl_wr;"),
    ("amb_table_access", "prove", "rtl/amb_table_access.v",
     "end else if (init_done) begin",
     "end else if (1'b0) begin"),
    ("amb_rg_delay", "delay3", "rtl/amb_rg_delay.v",
     "wire fcs_poison = mux_fcs_first && (!cur_have || cur_poison);",
     "wire fcs_poison = mux_fcs_first && cur_poison;"),
    ("amb_rg_delay", "delay3", "rtl/amb_rg_delay.v",
     "wire act_now_cur = rv_dl_valid && (rd_act_ptr == cur_ptr);",
     "wire act_now_cur = 1'b0;"),
    ("amb_rg_delay", "delay2", "rtl/amb_rg_delay.v",
     "wire [CRC_W-1:0] crc_base = mux_first ? CRC_INIT : rd_crc;",
     "wire [CRC_W-1:0] crc_base = rd_crc;"),
    ("amb_rg_delay", "delay2", "rtl/amb_rg_delay.v",
     "xgmii_txc <= {AMB_BE_W{1'b1}};",
     "xgmii_txc <= {AMB_BE_W{1'b0}};"),
    ("amb_rg_regs", "command_short", "rtl/amb_rg_regs.v",
     "rr_rs_pend_q <= rr_rs_pend_q && !rr_rs_ack;",
     "rr_rs_pend_q <= rr_rs_pend_q;"),
    ("amb_rg_regs", "log", "rtl/amb_rg_regs.v",
     "rr_log_rd_q <= rr_log_rd_q + 1'b1;",
     "rr_log_rd_q <= rr_log_rd_q;"),
    ("amb_rg_regs", "log", "rtl/amb_rg_regs.v",
     "rr_log_ts_q[rr_log_wr_q] <= rej_ts;",
     "rr_log_ts_q[rr_log_wr_q] <= rr_cycle_q;"),
    ("amb_rg_regs", "log", "rtl/amb_rg_regs.v",
     "end else if (rr_log_pop && !rr_log_push) begin",
     "end else if (rr_log_pop) begin"),
    ("amb_rg_regs", "overflow", "rtl/amb_rg_regs.v",
     "wire rr_log_overflow = rej_valid && rr_log_full;",
     "wire rr_log_overflow = rej_valid && rr_log_full && !rr_log_pop;"),
    ("amb_rg_regs", "overflow", "rtl/amb_rg_regs.v",
     "wire rr_log_push = rej_valid && !rr_log_full;",
     "wire rr_log_push = rej_valid;"),
    ("amb_rg_verdict", "prove", "rtl/amb_rg_verdict.v",
     "wire rv_host_go = rr_rv_req && !rv_tbl_ack && !rv_form;",
     "wire rv_host_go = rr_rv_req && !rv_tbl_ack;"),
    ("amb_rg_verdict", "prove", "rtl/amb_rg_verdict.v",
     "(rv_has_payload ? rv_seq_new : (rv_h_syn && !rv_h_rst));",
     "(rv_has_payload ? rv_seq_new : rv_h_syn);"),
    ("amb_rg_verdict", "prove", "rtl/amb_rg_verdict.v",
     "wire rv_seq_carry = rv_has_payload ? rv_h_fin : 1'b1;",
     "wire rv_seq_carry = rv_has_payload ? 1'b0 : 1'b1;"),
    ("amb_rg_verdict", "prove", "rtl/amb_rg_verdict.v",
     "wire rv_frq_push = rx_fr_valid && !(rv_frq_empty && rv_form);",
     "wire rv_frq_push = rx_fr_valid;"),
    ("amb_rg_verdict", "prove", "rtl/common/amb_fifo.v",
     "if (fifo_push && !fifo_pop) begin",
     "if (fifo_push) begin"),
    ("amb_rg_state", "count", "rtl/amb_rg_state.v",
     "if (rs_pend_valid[match_entry] && rs_pend_index[match_entry] == rs_index_s6 && "
     "rs_check_rd_s6) begin",
     "if (rs_pend_valid[match_entry] && !rs_pend_issued[match_entry] &&\n"
     "          rs_pend_index[match_entry] == rs_index_s6 && rs_check_rd_s6) begin"),
    ("amb_rg_state", "count", "rtl/amb_rg_state.v",
     "if (!rs_pend_valid[match_entry]) begin",
     "if (!rs_pend_valid[match_entry] || match_entry == 0) begin"),
    ("amb_rg_state", "lemmas", "rtl/amb_rg_state.v",
     "        if (rs_issue_charge && rs_cand_slot == table_entry[PENDING_AW-1:0]) begin\n"
     "          rs_pend_issued[table_entry] <= 1'b1;",
     "        if (rs_issue_charge && rs_cand_slot == table_entry[PENDING_AW-1:0]) begin\n"
     "          rs_pend_valid[table_entry] <= 1'b0;\n"
     "          rs_pend_issued[table_entry] <= 1'b1;"),
    ("amb_rg_state", "order", "rtl/amb_rg_state.v",
     "wire rs_order_pop = !rs_order_empty && (rs_head_host ? rs_issue_host : !rs_cand_any);",
     "wire rs_order_pop = !rs_order_empty && (rs_head_host ? rs_issue_host : rs_issue_charge);"),
    ("amb_rg_state", "drain", "rtl/amb_rg_state.v",
     "wire rs_wb_write = rs_exp_port_free && (rs_wb_count != {WB_CW{1'b0}}) && !rs_dr_read;",
     "wire rs_wb_write = rs_exp_port_free && (rs_wb_count != {WB_CW{1'b0}}) && !rs_dr_read &&\n"
     "      rs_order_empty;"),
]


def tasks_of(sby):
    out = subprocess.run(["sby", "--dumptasks", str(sby)], cwd=ROOT, capture_output=True,
                         text=True, check=True).stdout
    return [t for t in out.split() if t] or [None]


def task_options(workdir):
    """Mode, depth and expected status from the task's own preprocessed config."""
    mode, depth, expect = None, None, "pass"
    section = None
    for line in (workdir / "config.sby").read_text().splitlines():
        line = line.strip()
        if line.startswith("["):
            section = line.strip("[]")
            continue
        if section != "options" or not line:
            continue
        key, _, value = line.partition(" ")
        if key == "mode":
            mode = value.strip()
        elif key == "depth":
            depth = int(value)
        elif key == "expect":
            expect = value.strip().lower()
    return mode, depth, expect


def describe(mode, depth):
    if mode == "prove":
        return "unbounded proof" + (f" (induction depth {depth})" if depth else "")
    if mode in ("bmc", "cover"):
        return f"{mode} to depth {depth if depth else 20}"
    return f"mode {mode}"


def run_task(sby, task, workdir=None, name=None):
    name = name or sby.stem + (f"_{task}" if task else "")
    workdir = workdir or BUILD / name
    cmd = ["sby", "-f", "-d", str(workdir.relative_to(ROOT)), str(sby.relative_to(ROOT))]
    if task:
        cmd.append(task)
    env = dict(os.environ, TMPDIR=os.environ.get("TMPDIR", "/tmp"))
    start = time.monotonic()
    try:
        proc = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True, env=env,
                              timeout=TASK_TIMEOUT)
        rc, log = proc.returncode, proc.stdout + proc.stderr
    except subprocess.TimeoutExpired as exc:
        rc = None
        log = (exc.stdout or b"").decode(errors="replace") if isinstance(exc.stdout, bytes) \
            else (exc.stdout or "")
    seconds = time.monotonic() - start
    BUILD.mkdir(parents=True, exist_ok=True)
    (BUILD / f"{name}.log").write_text(log)

    if rc is None:
        return name, False, f"timed out after {TASK_TIMEOUT} s", seconds
    status_file = workdir / "status"
    if not status_file.exists() or not (workdir / "config.sby").exists():
        return name, False, f"no status written (sby rc {rc})", seconds
    status = status_file.read_text().split()
    status = status[0] if status else "NONE"
    mode, depth, expect = task_options(workdir)
    ok = rc == 0 and status.lower() in expect.split(",")
    detail = f"{status} ({describe(mode, depth)}"
    detail += f", expected {expect.upper()})" if expect != "pass" else ")"
    if not ok:
        failed = re.findall(r"failed assertion (\S+)", log)
        if failed:
            detail += " failed: " + ", ".join(sorted(set(failed)))
    return name, ok, detail, seconds


def run_mutant(number, job, task, path, old, new):
    """Run one task on a mutated copy of one RTL file, and pass only if the task fails."""
    name = f"mutant{number}_{job}_{task}"
    mutdir = BUILD / "mutants" / name
    shutil.rmtree(mutdir, ignore_errors=True)
    mutdir.mkdir(parents=True)
    text = (ROOT / path).read_text()
    if text.count(old) != 1:
        return name, False, f"mutation does not apply once to {path}", 0.0
    mutated = mutdir / Path(path).name
    mutated.write_text(text.replace(old, new))

    sby_text = (FORMAL / f"{job}.sby").read_text()
    pattern = re.compile(rf"^({re.escape(path)})\s+{re.escape(path)}\s*$", re.M)
    if not pattern.search(sby_text):
        return name, False, f"{job}.sby does not list {path}", 0.0
    sby_text = pattern.sub(rf"\1 {mutated.relative_to(ROOT)}", sby_text)
    if re.search(rf"^{task}: depth \d+$", sby_text, re.M):
        sby_text = re.sub(rf"^{task}: mode prove$", f"{task}: mode bmc", sby_text, flags=re.M)
        sby_text = re.sub(rf"^{task}: depth \d+$", f"{task}: depth {MUTANT_BMC_DEPTH}",
                          sby_text, flags=re.M)
    sby = mutdir / f"{job}.sby"
    sby.write_text(sby_text)

    _, _, detail, seconds = run_task(sby, task, mutdir / "sby", f"{name}")
    status = detail.split()[0]
    ok = status == "FAIL"
    return name, ok, ("caught, " if ok else "NOT caught, ") + detail, seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("jobs", nargs="*", help="sby file stems to run, default all")
    parser.add_argument("--no-mutants", action="store_true",
                        help="skip the mutants that show each job can fail")
    parser.add_argument("--mutants-only", action="store_true",
                        help="run only the mutants, not the proofs and covers")
    args = parser.parse_args()
    if args.no_mutants and args.mutants_only:
        print("formal: --no-mutants and --mutants-only exclude each other")
        return 1

    if shutil.which("sby") is None:
        print("formal: sby not found")
        return 1
    files = sorted(FORMAL.glob("*.sby"))
    if args.jobs:
        files = [f for f in files if f.stem in args.jobs]
        missing = set(args.jobs) - {f.stem for f in files}
        if missing:
            print("formal: no such job: " + ", ".join(sorted(missing)))
            return 1
    if not files:
        print("formal: no .sby files found")
        return 1

    # Tasks are independent, so JOBS of them run at once
    results = []
    jobs = int(os.environ.get("JOBS") or os.cpu_count() or 1)
    work = [] if args.mutants_only else [(sby, task) for sby in files for task in tasks_of(sby)]
    mutants = [] if args.no_mutants else [
        (number, *row) for number, row in enumerate(MUTANTS, 1)
        if not args.jobs or row[0] in args.jobs]
    with ThreadPoolExecutor(max_workers=max(1, jobs)) as pool:
        runs = [pool.submit(run_task, *item) for item in work]
        runs += [pool.submit(run_mutant, *item) for item in mutants]
        for run in runs:
            name, ok, detail, seconds = run.result()
            print(f"{'PASS' if ok else 'FAIL'}  {name:34s} {detail}  {seconds:.0f} s", flush=True)
            results.append(ok)

    passed = sum(results)
    print(f"formal: {passed} of {len(results)} tasks passed")
    return 0 if passed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
