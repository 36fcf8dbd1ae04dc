#!/usr/bin/env python3
import argparse
import json
import pathlib
import sys

# Last result of each stage and the metrics file that describes the design there
STAGES = [
    ("routed", "6_final.odb", "6_report.json", "finish"),
    ("clock tree", "4_cts.odb", "4_1_cts.json", "cts"),
    ("placed, timing repaired", "3_6_place_repair_timing.odb", "3_6_place_repair_timing.json",
     "place_repair_timing"),
    ("placed", "3_place.odb", "3_5_place_dp.json", "detailedplace"),
]


class ReportError(Exception):
    pass


def read_json(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return json.loads(path.read_text())


def metric(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"no {key} in {path}")
    return float(metrics[key])


def read_corners(path, stage):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    slacks, port_clock = {}, None
    for line in path.read_text().splitlines():
        words = line.split()
        if words[0] == "stage":
            if words[1:] != [stage]:
                raise ReportError(f"{path} is from {' '.join(words[1:])}, the last result is {stage}")
            continue
        if words[0] == "parasitics":
            continue
        if words[0] == "port_clock":
            if words[1:] == ["ideal"]:
                port_clock = "ideal"
            elif len(words) == 4:
                port_clock = f"{float(words[2]):.1f} / {float(words[3]):.1f}"
            else:
                raise ReportError(f"unparsed line in {path}: {line}")
            continue
        if len(words) != 3 or words[1] not in ("setup", "hold", "internal"):
            raise ReportError(f"unparsed line in {path}: {line}")
        if words[1] == "internal" and words[2] == "none":
            slacks[(words[0], words[1])] = None
            continue
        value = float(words[2])
        # OpenSTA returns a huge slack where a corner has no constrained path
        if abs(value) > 1e9:
            raise ReportError(f"no constrained path for {words[0]} {words[1]} in {path}")
        slacks[(words[0], words[1])] = value
    return slacks, port_clock


def unit_figures(work, unit):
    results = work / "results/asap7" / unit / "base"
    logs = work / "logs/asap7" / unit / "base"
    reports = work / "reports/asap7" / unit / "base"
    for stage, odb, metrics_name, prefix in STAGES:
        if (results / odb).is_file():
            break
    else:
        raise ReportError(f"{unit}: not placed, no {results}/3_place.odb")

    metrics_path = logs / metrics_name
    metrics = read_json(metrics_path)
    design = prefix + "__design__instance__"
    slacks, port_clock = read_corners(reports / "bgn_corners.txt", odb[:-len(".odb")])
    figures = {
        "unit": unit,
        "stage": stage,
        "cells": metric(metrics, design + "count__stdcell", metrics_path),
        "macros": metric(metrics, design + "count__macros", metrics_path),
        "area": metric(metrics, design + "area", metrics_path),
        "utilization": metric(metrics, design + "utilization", metrics_path),
        "slack": slacks,
        "port_clock": port_clock,
    }
    if stage == "routed":
        route_path = logs / "5_2_route.json"
        figures["drc"] = metric(read_json(route_path), "detailedroute__route__drc_errors",
                                route_path)
    return figures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--config-units", required=True,
                        help="units and block runs of the layout config, as make pnr-report lists them")
    parser.add_argument("work", type=pathlib.Path, help="WORK_HOME of the flow runs")
    parser.add_argument("units", nargs="*", help="units to report (default: every unit run)")
    args = parser.parse_args()

    config_units = args.config_units.split()
    if not config_units:
        print("pnr-report: no unit in the layout config", file=sys.stderr)
        return 1
    unknown = [unit for unit in args.units if unit not in config_units]
    if unknown:
        print(f"pnr-report: {' '.join(unknown)} not in the layout config", file=sys.stderr)
        return 1
    units = args.units
    if not units:
        units = [unit for unit in config_units if (args.work / "results/asap7" / unit).is_dir()]
        if not units:
            print(f"pnr-report: no unit has results under {args.work}", file=sys.stderr)
            return 1

    corners = ["WC", "BC"]
    header = ["unit", "stage", "cells", "macros", "area um2", "util %"]
    for corner in corners:
        header += [f"{corner} setup ps", f"{corner} hold ps"]
    header += ["WC reg to reg ps", "port clock late / early ps", "DRC"]
    print("| " + " | ".join(header) + " |")
    print("|" + "---|" * len(header))

    failed = False
    for unit in units:
        try:
            figures = unit_figures(args.work, unit)
            row = [unit, figures["stage"], f"{figures['cells']:,.0f}", f"{figures['macros']:.0f}",
                   f"{figures['area']:,.1f}", f"{100 * figures['utilization']:.1f}"]
            for corner in corners:
                for check in ("setup", "hold"):
                    if (corner, check) not in figures["slack"]:
                        raise ReportError(f"{unit}: no {corner} {check} slack")
                    row.append(f"{figures['slack'][(corner, check)]:+.1f}")
            if ("WC", "internal") not in figures["slack"]:
                raise ReportError(f"{unit}: no WC register to register slack")
            internal = figures["slack"][("WC", "internal")]
            row.append("no path" if internal is None else f"{internal:+.1f}")
            if figures["port_clock"] is None:
                raise ReportError(f"{unit}: no port clock line")
            row.append(figures["port_clock"])
            row.append(f"{figures['drc']:.0f}" if "drc" in figures else "not routed")
            print("| " + " | ".join(row) + " |")
        except ReportError as error:
            print(f"pnr-report: {error}", file=sys.stderr)
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
