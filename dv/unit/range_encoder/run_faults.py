#!/usr/bin/env python3
"""Apply each deliberate test bug of faults.tsv to a copy of the range encoder and require that
its named check fires in simulation and in the proof."""

import argparse
import os
import re
import shlex
import subprocess
import sys

SOURCE = "rtl/ila_range_encoder.sv"
TABLE = "dv/unit/range_encoder/faults.tsv"
PROOF = "formal/encoder/encoder.sby"
PROOF_TASK = "w16"
TEST_SOURCES = ["rtl/ila_pkg.sv", None, "dv/unit/range_encoder/tb_range_ref_pkg.sv",
                "dv/unit/range_encoder/tb_range_encoder.sv"]

SIM_FIRED = re.compile(r"Assertion failed in \S*?\b(a_\w+)")
PROOF_FIRED = re.compile(r"failed assertion \S*?\b(a_\w+)")


def read_table():
    with open(TABLE) as handle:
        lines = [line.rstrip("\n") for line in handle if not line.startswith("#")]
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:] if line]


def run(command, log, timeout, cwd=None):
    with open(log, "w") as handle:
        try:
            done = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, cwd=cwd,
                                  timeout=timeout)
        except subprocess.TimeoutExpired:
            return None
    return done.returncode


def fired(pattern, log):
    with open(log, errors="replace") as handle:
        return sorted(set(pattern.findall(handle.read())))


def simulate(fault, folder, copy, verilator, timeout):
    build_log = os.path.join(folder, "sim_build.log")
    run_log = os.path.join(folder, "sim.log")
    sources = [copy if path is None else path for path in TEST_SOURCES]
    command = shlex.split(verilator) + ["-Irtl", "--top-module", "tb_range_encoder", "--Mdir",
                                        os.path.join(folder, "obj"), "-o", "sim"] + sources
    status = run(command, build_log, timeout)
    if status is None:
        return "build timed out", []
    if status != 0:
        return "build failed", []
    status = run([os.path.join(folder, "obj", "sim"), "+verilator+seed+1",
                  "+verilator+rand+reset+2"], run_log, timeout)
    if status is None:
        return "run timed out", []
    checks = fired(SIM_FIRED, run_log)
    if status == 0:
        return "test passed", checks
    return ("caught" if fault["check"] in checks else "other failure"), checks


def prove(fault, folder, copy, timeout):
    with open(PROOF) as handle:
        script = handle.read()
    script = script.replace("\n" + SOURCE + "\n", "\n" + os.path.abspath(copy) + "\n")
    sby_file = os.path.join(folder, "encoder.sby")
    with open(sby_file, "w") as handle:
        handle.write(script)
    log = os.path.join(folder, "proof.log")
    status = run(["sby", "-f", "-d", os.path.join(folder, "proof"), sby_file, PROOF_TASK], log,
                 timeout)
    if status is None:
        return "timed out", []
    checks = fired(PROOF_FIRED, log)
    if status == 0:
        return "proof passed", checks
    return ("caught" if fault["check"] in checks else "other failure"), checks


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--verilator", required=True)
    parser.add_argument("--timeout", type=int, default=600)
    args = parser.parse_args()

    with open(SOURCE) as handle:
        product = handle.read()

    failures = 0
    print(f"{'id':4} {'check':16} {'simulation':14} {'proof':14} checks fired (simulation; proof)")
    for fault in read_table():
        if product.count(fault["old"]) != 1:
            print(f"{fault['id']:4} {fault['check']:16} text to replace is not unique or absent")
            failures += 1
            continue
        folder = os.path.join(args.build, fault["id"])
        os.makedirs(folder, exist_ok=True)
        copy = os.path.join(folder, os.path.basename(SOURCE))
        with open(copy, "w") as handle:
            handle.write(product.replace(fault["old"], fault["new"]))

        sim_result, sim_checks = simulate(fault, folder, copy, args.verilator, args.timeout)
        proof_result, proof_checks = prove(fault, folder, copy, args.timeout)
        if sim_result != "caught" or proof_result != "caught":
            failures += 1
        fired_list = (", ".join(sim_checks) or "none") + "; " + (", ".join(proof_checks) or "none")
        print(f"{fault['id']:4} {fault['check']:16} {sim_result:14} {proof_result:14} {fired_list}",
              flush=True)

    print(f"{failures} of {len(read_table())} faults not caught by their check")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
