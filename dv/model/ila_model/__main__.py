import argparse
import os
import sys
import time

from . import cases


def main(argv=None):
    parser = argparse.ArgumentParser(prog="ila_cases", description="Write a top-level test case file.")
    parser.add_argument("case", nargs="?", help="case name")
    parser.add_argument("-o", "--output", help="case file to write")
    parser.add_argument("--seed", type=lambda text: int(text, 0), help="replace the case's own seed")
    parser.add_argument("--counts", help="file for the per-rule entry counts, the case file name with .counts "
                                         "appended if omitted, - for standard output")
    parser.add_argument("--list", action="store_true", help="print the case names")
    parser.add_argument("--placement-cost", type=int, metavar="COMMANDS",
                        help="run the churn workload in the model alone and print the write slots and entry "
                             "writes per insert")
    args = parser.parse_args(argv)

    if args.placement_cost:
        print(cases.placement_cost(args.placement_cost, args.seed))
        return 0

    if args.list or not args.case:
        print("\n".join(sorted(cases.CASES)))
        return 0
    if args.case not in cases.CASES:
        parser.error("unknown case %s" % args.case)
    if not args.output:
        parser.error("an output file is needed")

    started = time.time()
    options = {}
    if args.seed is not None:
        options["seed"] = args.seed
    scenario = cases.CASES[args.case](**options)
    text = scenario.writer.text()
    folder = os.path.dirname(os.path.abspath(args.output))
    os.makedirs(folder, exist_ok=True)
    with open(args.output, "w") as handle:
        handle.write(text)

    report = scenario.counts()
    status = 0
    if hasattr(scenario, "churn"):
        churn, worse = cases.churn_report(scenario)
        report += churn
        if worse:
            status = 1
    report.append("%s: %d records, %d commands, generated in %.1f s" % (
        args.case, sum(1 for line in text.splitlines() if line and line[0] != "#"),
        scenario.writer.version, time.time() - started))
    if args.counts == "-":
        print("\n".join(report))
    else:
        with open(args.counts or args.output + ".counts", "w") as handle:
            handle.write("\n".join(report) + "\n")
        summary = [line for line in report if line.startswith(("rules where", "churn inserts", "fill inserts"))]
        print("\n".join(summary + report[-1:]))
    return status


if __name__ == "__main__":
    sys.exit(main())
