#!/usr/bin/env python3
# =============================================================================
# check_pnr.py : layout results per unit, fails on any gap
# =============================================================================
import json
import re
import sys
from pathlib import Path

out = Path(sys.argv[1])
units = [line.split()[0] for line in Path(sys.argv[2]).read_text().splitlines()
         if line.strip() and not line.startswith("#")]

counts = {
    "unrouted": r"^unrouted nets (\d+)$",
    "instances": r"^instances (\d+)$",
    "tns WC": r"^setup tns WC (-?\d+\.\d+)$",
    "tns BC": r"^setup tns BC (-?\d+\.\d+)$",
}
corners = ("setup WC", "hold WC", "setup BC", "hold BC")


def worst_slack(text, name):
    """Lowest group slack of one section, or None when the section is missing or empty."""
    kind, corner = name.split()
    section = re.search(rf"^{kind} slack {corner}\n(.*?)(?:\n\n|\Z)", text, re.MULTILINE | re.DOTALL)
    if not section:
        return None
    slacks = []
    for line in section.group(1).splitlines():
        if line.startswith(("Group", "---")):
            continue
        match = re.fullmatch(r"\S+\s+(-?\d+\.\d+)", line.strip())
        if not match:
            return None
        slacks.append(float(match.group(1)))
    return min(slacks) if slacks else None



def metric(unit, stage, key):
    """One figure of the flow's metrics for a stage, or None."""
    path = out / "logs" / "asap7" / unit / "base" / f"{stage}.json"
    try:
        return float(json.loads(path.read_text())[key])
    except (OSError, ValueError, KeyError, TypeError):
        return None


def peak_memory(unit):
    """Largest resident size of any flow step of a unit in GB, and that step."""
    peak, step = None, None
    for log in sorted((out / "logs" / "asap7" / unit / "base").glob("*.log")):
        for match in re.finditer(r"Peak memory: (\d+)KB", log.read_text(errors="replace")):
            size = int(match.group(1)) / 1024 / 1024
            if peak is None or size > peak:
                peak, step = size, log.stem
    return peak, step


failed = False
print(f"{'unit':24} {'cells':>8} {'util':>5} {'WNS WC':>8} {'TNS WC':>9} {'hold WC':>8} {'WNS BC':>8} "
      f"{'TNS BC':>9} {'hold BC':>8} {'unrouted':>8} {'DRC':>5} {'WNS fp':>8} {'drop':>7} {'peak GB':>8}")
for unit in units:
    report = out / unit / "signoff.rpt"
    drc = out / "reports" / "asap7" / unit / "base" / "5_route_drc.rpt"
    reason = out / unit / "failed"
    if reason.is_file():
        print(f"{unit:24} failed: {reason.read_text().strip()}")
        failed = True
        continue
    if not report.is_file() or not drc.is_file():
        print(f"{unit:24} missing report")
        failed = True
        continue
    text = report.read_text()
    values = {}
    for name in corners:
        values[name] = worst_slack(text, name)
    for name, pattern in counts.items():
        match = re.search(pattern, text, re.MULTILINE)
        values[name] = float(match.group(1)) if match else None

    # Utilization after routing, and the setup slack of the floorplan before
    # placement, whose drop to the routed WC slack is the margin between units
    values["utilization"] = metric(unit, "6_report", "finish__design__instance__utilization")
    values["floorplan WNS"] = metric(unit, "2_1_floorplan", "floorplan__timing__setup__ws")
    missing = [name for name, value in values.items() if value is None]
    if missing:
        print(f"{unit:24} no result for {', '.join(missing)}")
        failed = True
    else:
        # The router's last count must agree with its violation report
        route_log = out / "logs" / "asap7" / unit / "base" / "5_2_route.log"
        counted = re.findall(r"Number of violations = (\d+)", route_log.read_text()) if route_log.is_file() else []
        violations = sum(1 for line in drc.read_text().splitlines() if line.strip().startswith("violation type"))
        if not counted or int(counted[-1]) != violations:
            print(f"{unit:24} router count {counted[-1:]} and report ({violations}) disagree")
            failed = True
            continue
        row_ok = (min(values[k] for k in corners) >= 0
                  and values["unrouted"] == 0 and violations == 0)
        failed |= not row_ok
        drop = values["floorplan WNS"] - values["setup WC"]
        peak, step = peak_memory(unit)
        if peak is None:
            print(f"{unit:24} no peak memory in the flow logs")
            failed = True
            continue
        print(f"{unit:24} {int(values['instances']):8d} {100 * values['utilization']:5.1f} "
              f"{values['setup WC']:8.1f} {values['tns WC']:9.1f} {values['hold WC']:8.1f} "
              f"{values['setup BC']:8.1f} {values['tns BC']:9.1f} {values['hold BC']:8.1f} "
              f"{int(values['unrouted']):8d} {violations:5d} {values['floorplan WNS']:8.1f} {drop:7.1f}"
              f" {peak:8.1f}  {'pass' if row_ok else 'FAIL'} (peak in {step})")

print("pnr:", "FAIL" if failed else "pass")
sys.exit(1 if failed else 0)
