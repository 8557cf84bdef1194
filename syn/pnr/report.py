#!/usr/bin/env python3
"""Print the table of `make pnr`, one row per laid-out unit of RF-control: standard cells and
macros, cell area (um2), utilization, setup WNS/TNS and hold WNS per corner (ps, from
syn/pnr/corners.tcl on the routed database with extracted parasitics), violating endpoints,
router DRC violations, unrouted nets, run time and peak memory. Reads under PNR_DIR, per unit
U: logs/asap7/dnb_U/RFCTL/{6_report.json, 5_2_route.json, corners.log, time.log}. Fails (exit
1) on a missing report or field, an unparsed corner line, a negative slack, a DRC violation or
an unrouted net, after printing every row. Usage: report.py PNR_DIR UNIT..."""
import json
import re
import sys

CORNERS = ["WC", "BC"]


class Missing(Exception):
    pass


def read(path):
    try:
        with open(path) as f:
            return f.read()
    except OSError:
        raise Missing("missing report " + path)


def metric(data, key, path):
    if key not in data:
        raise Missing("no %s in %s" % (key, path))
    return data[key]


def unit_row(base, unit):
    log = "%s/logs/asap7/dnb_%s/RFCTL" % (base, unit)
    fin = json.loads(read(log + "/6_report.json"))
    route = json.loads(read(log + "/5_2_route.json"))
    row = {
        "cells": metric(fin, "finish__design__instance__count__stdcell", log + "/6_report.json"),
        "macros": metric(fin, "finish__design__instance__count__macros", log + "/6_report.json"),
        "area": metric(fin, "finish__design__instance__area", log + "/6_report.json"),
        "util": metric(fin, "finish__design__instance__utilization", log + "/6_report.json"),
        "drc": metric(route, "detailedroute__route__drc_errors", log + "/5_2_route.json"),
    }
    corners = read(log + "/corners.log")
    seen = {}
    for line in corners.splitlines():
        f = line.split()
        if f[:1] == ["CORNER"]:
            if len(f) != 8:
                raise Missing("unparsed corner line in %s: %s" % (log, line))
            seen[f[1]] = [float(x) for x in f[2:]]
        elif f[:1] == ["NETS"]:
            if len(f) != 4:
                raise Missing("unparsed net line in %s: %s" % (log, line))
            row["nets"] = int(f[1])
            row["unrouted"] = int(f[3])
    if "PARASITICS spef" not in corners:
        raise Missing("corner timing without extracted parasitics in " + log)
    for c in CORNERS:
        if c not in seen:
            raise Missing("no timing of corner %s in %s/corners.log" % (c, log))
    if "nets" not in row:
        raise Missing("no routing check in %s/corners.log" % log)
    row["corners"] = seen
    t = read(log + "/time.log")
    wall = re.search(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (\S+)", t)
    mem = re.search(r"Maximum resident set size \(kbytes\): (\d+)", t)
    if not wall or not mem:
        raise Missing("no run time or peak memory in %s/time.log" % log)
    parts = [float(x) for x in wall.group(1).split(":")]
    secs = sum(p * 60 ** i for i, p in enumerate(reversed(parts)))
    row["time"] = "%d:%02d" % (secs // 3600, (secs % 3600) // 60)
    row["mem"] = int(mem.group(1)) / 1e6
    return row


def main():
    if len(sys.argv) < 3:
        print("pnr report: usage: report.py PNR_DIR UNIT...")
        sys.exit(1)
    base = sys.argv[1]
    cols = "%-13s %7s %6s %9s %5s" + " %8s %9s %8s" * len(CORNERS) + " %6s %5s %8s %6s %6s"
    print(cols % (("unit", "cells", "macros", "area_um2", "util")
                  + sum((("wns_" + c, "tns_" + c, "hold_" + c) for c in CORNERS), ())
                  + ("viol", "drc", "unrouted", "h:mm", "mem_GB")))
    bad = 0
    for unit in sys.argv[2:]:
        try:
            r = unit_row(base, unit)
        except Missing as e:
            print("%-13s pnr report: %s" % (unit, e))
            bad = 1
            continue
        timing = ()
        viol = 0
        for c in CORNERS:
            ws, tns, nsetup, hws, htns, nhold = r["corners"][c]
            timing += ("%.0f" % ws, "%.0f" % tns, "%.0f" % hws)
            viol = int(nsetup + nhold)
            if ws < 0 or hws < 0:
                bad = 1
        if r["drc"] != 0 or r["unrouted"] != 0 or viol != 0:
            bad = 1
        print(cols % ((unit, r["cells"], r["macros"], "%.0f" % r["area"],
                       "%.0f%%" % (100 * r["util"]))
                      + timing + (viol, r["drc"], r["unrouted"], r["time"], "%.1f" % r["mem"])))
    if bad:
        print("pnr report: a unit is missing a report, misses timing, has DRC violations or "
              "unrouted nets (rows above)")
    sys.exit(bad)


if __name__ == "__main__":
    main()
