#!/usr/bin/env python3
"""Layout sign-off check"""

import json
import sys

# Read the final metrics and those of detailed routing
log_dir = sys.argv[1]
with open(f"{log_dir}/6_report.json", encoding="utf-8") as handle:
    finish = json.load(handle)
with open(f"{log_dir}/5_1_grt.json", encoding="utf-8") as handle:
    global_route = json.load(handle)
with open(f"{log_dir}/5_2_route.json", encoding="utf-8") as handle:
    route = json.load(handle)

# Count the nets that detailed routing left out
design_nets = global_route.get("globalroute__design__nets")
routed_nets = route.get("detailedroute__route__net")
special_nets = route.get("detailedroute__route__net__special")
unrouted = None
if None not in (design_nets, routed_nets, special_nets):
    unrouted = design_nets - routed_nets - special_nets

checks = [
    ("setup slack (ns)", finish.get("finish__timing__setup__ws"), lambda value: value >= 0),
    ("hold slack (ns)", finish.get("finish__timing__hold__ws"), lambda value: value >= 0),
    ("setup violations", finish.get("finish__timing__drv__setup_violation_count"), lambda value: value == 0),
    ("hold violations", finish.get("finish__timing__drv__hold_violation_count"), lambda value: value == 0),
    ("global route overflow", global_route.get("globalroute__design__violations"), lambda value: value == 0),
    ("unrouted nets", unrouted, lambda value: value == 0),
    ("router DRC errors", route.get("detailedroute__route__drc_errors"), lambda value: value == 0),
    ("antenna violations", route.get("detailedroute__antenna__violating__nets"), lambda value: value == 0),
]

failed = 0
for name, value, good in checks:
    verdict = "missing" if value is None else ("ok" if good(value) else "FAIL")
    failed += verdict != "ok"
    print(f"{name:<20} {value!s:>12}  {verdict}")
print("layout check passed" if not failed else f"layout check failed on {failed} items")
sys.exit(1 if failed else 0)
