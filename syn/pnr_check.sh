#!/usr/bin/env bash
# Checks one layout of the OpenROAD flow: the detailed router left no DRC violation, the
# finished design has no setup or hold violation at any corner (CORNERS WC and BC), and
# the sign-off checks of syn/pnr_signoff.tcl (run in the flow's final report) found, at
# every corner, no negative recovery or removal slack and no violated crossing bound, that
# every port has an input or output delay (clock ports excepted), and that every port delay
# was referred to the clock tree after clock tree synthesis (syn/vg_port_ref.tcl).
# Reads the flow's metrics files and the sign-off report; a missing file, metric, corner
# or field fails the check.
# Usage: pnr_check.sh NAME LOG_DIR REPORT_DIR
#   (LOG_DIR: the flow's logs/asap7/<nickname>/base; REPORT_DIR: its reports/... /base)
set -euo pipefail
name=$1; dir=$2; rpt=$3
python3 - "$name" "$dir/5_2_route.json" "$dir/6_report.json" "$rpt/vg_signoff.txt" <<'PY'
import json, sys
name, route, final, signoff = sys.argv[1:5]
m = {}
for f in (route, final):
    m.update(json.load(open(f)))
keys = ["detailedroute__route__drc_errors", "finish__timing__setup__ws",
        "finish__timing__hold__ws", "finish__timing__drv__setup_violation_count",
        "finish__timing__drv__hold_violation_count", "finish__design__instance__count__stdcell",
        "finish__design__instance__area__stdcell", "finish__power__total"]
missing = [k for k in keys if k not in m]
if missing:
    sys.exit(f"pnr {name}: metrics missing: {' '.join(missing)}")
ok = (m[keys[0]] == 0 and m[keys[1]] >= 0 and m[keys[2]] >= 0 and m[keys[3]] == 0
      and m[keys[4]] == 0)
print(f"pnr {name}: {m[keys[5]]} cells, {m[keys[6]]:.1f} um2, route DRC {m[keys[0]]}, "
      f"setup WNS {m[keys[1]]:.1f} ps, hold WNS {m[keys[2]]:.1f} ps, "
      f"power {m[keys[7]] * 1e3:.3f} mW (last corner, the flow's default activity)")

# Sign-off report: "corner C recovery_ws R removal_ws M crossings N crossing_ws W
# crossing_violations V primary_clocks P", one line per corner; "none" where no path exists.
fields = ["recovery_ws", "removal_ws", "crossings", "crossing_ws", "crossing_violations",
          "primary_clocks"]
# "ports without_delay B": port bits without an input or output delay.
# "ports unreferenced_delays U": port delays left at the ideal clock edge.
corners = {}
port_bits = None
unref = None
for line in open(signoff):
    tok = line.split()
    if len(tok) == 3 and tok[:2] == ["ports", "without_delay"]:
        port_bits = int(tok[2])
        continue
    if len(tok) == 3 and tok[:2] == ["ports", "unreferenced_delays"]:
        unref = int(tok[2])
        continue
    if len(tok) != 14 or tok[0] != "corner" or tok[2::2] != fields:
        sys.exit(f"pnr {name}: unparsed sign-off line: {line.strip()}")
    corners[tok[1]] = dict(zip(fields, tok[3::2]))
if port_bits is None:
    sys.exit(f"pnr {name}: sign-off report has no ports line")
print(f"pnr {name}: {port_bits} port bits without an input or output delay"
      + (" (listed in the final report's log)" if port_bits else ""))
ok = ok and port_bits == 0
if unref is None:
    sys.exit(f"pnr {name}: sign-off report has no unreferenced_delays line")
print(f"pnr {name}: {unref} port delays not referred to the clock tree")
ok = ok and unref == 0
for c in ("WC", "BC"):
    if c not in corners:
        sys.exit(f"pnr {name}: sign-off report has no corner {c}")

def slack(v):
    return None if v == "none" else float(v)

for c, f in sorted(corners.items()):
    rec, rem, ws = slack(f["recovery_ws"]), slack(f["removal_ws"]), slack(f["crossing_ws"])
    n, viol, prim = int(f["crossings"]), int(f["crossing_violations"]), int(f["primary_clocks"])
    bad = []
    if rec is not None and rec < 0:
        bad.append("recovery")
    if rem is not None and rem < 0:
        bad.append("removal")
    if viol > 0 or (ws is not None and ws < 0):
        bad.append(f"{viol} crossing bounds violated")
    if prim >= 2 and n == 0:
        bad.append("no crossing bound found")
    print(f"pnr {name} {c}: recovery WS {f['recovery_ws']} ps, removal WS {f['removal_ws']} "
          f"ps, {n} bounded crossing paths, worst {f['crossing_ws']} ps"
          + (": " + ", ".join(bad) if bad else ""))
    ok = ok and not bad
print(f"pnr {name}: {'pass' if ok else 'FAIL'}")
sys.exit(0 if ok else 1)
PY
