#!/usr/bin/env bash
# Checks one layout of the OpenROAD flow: the detailed router left no DRC violation and the
# finished design has no setup or hold violation at any corner (CORNERS WC and BC). Reads
# the flow's metrics files; a missing file or metric fails the check.
# Usage: pnr_check.sh NAME LOG_DIR   (LOG_DIR: the flow's logs/asap7/<nickname>/base)
set -euo pipefail
name=$1; dir=$2
python3 - "$name" "$dir/5_2_route.json" "$dir/6_report.json" <<'PY'
import json, sys
name, route, final = sys.argv[1:4]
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
      f"power {m[keys[7]] * 1e3:.3f} mW (last corner, the flow's default activity): "
      f"{'pass' if ok else 'FAIL'}")
sys.exit(0 if ok else 1)
PY
