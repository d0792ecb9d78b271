#!/usr/bin/env python3
# =============================================================================
# figures.py : pass figures of the layout runs
# =============================================================================
"""Print cells, area, slack per corner, unrouted nets and router DRC count.

Arguments are RUN=REPORT_DIR pairs. A run passes with every net routed, no
router DRC violation and no negative setup or hold slack at either corner.
A missing report or figure, or a line that does not parse, fails the run.
"""

import sys
from pathlib import Path

CORNERS = ("WC", "BC")


def read_figures(path):
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        if words[0] in ("cells", "physical_cells", "unrouted_nets") and len(words) == 2:
            figures[words[0]] = int(words[1])
        elif words[0] == "area_um2" and len(words) == 2:
            figures[words[0]] = float(words[1])
        elif words[0] in ("setup_slack_ps", "hold_slack_ps") and len(words) == 3:
            figures[(words[0], words[1])] = float(words[2])
        else:
            raise ValueError(f"{path}:{number}: cannot parse '{line}'")
    return figures


def drc_count(path):
    """Count violations; an empty report has none.

    Each violation starts with a 'violation type:' line at the margin, and
    its details are indented. Any other line at the margin is unparsable.
    """
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line[0].isspace():
            continue
        if line.startswith("violation type:"):
            count += 1
        else:
            raise ValueError(f"{path}:{number}: cannot parse '{line}'")
    return count


def check(run, report_dir):
    errors = []
    report_dir = Path(report_dir)
    figures_path = report_dir / "6_figures.txt"
    drc_path = report_dir / "5_route_drc.rpt"
    try:
        figures = read_figures(figures_path)
    except (OSError, ValueError) as error:
        return [f"{run}: {error}"]
    needed = ["cells", "area_um2", "unrouted_nets"]
    needed += [(kind, corner) for corner in CORNERS for kind in ("setup_slack_ps", "hold_slack_ps")]
    missing = [str(key) for key in needed if key not in figures]
    if missing:
        return [f"{run}: {figures_path} lacks {', '.join(missing)}"]
    try:
        drc = drc_count(drc_path)
    except (OSError, ValueError) as error:
        return [f"{run}: {error}"]

    print(f"{run}: cells {figures['cells']}, area {figures['area_um2']:.1f} um2")
    for corner in CORNERS:
        setup = figures[("setup_slack_ps", corner)]
        hold = figures[("hold_slack_ps", corner)]
        print(f"{run}: {corner} worst setup slack {setup:.1f} ps, worst hold slack {hold:.1f} ps")
        if setup < 0:
            errors.append(f"{run}: negative setup slack at {corner}")
        if hold < 0:
            errors.append(f"{run}: negative hold slack at {corner}")
    print(f"{run}: unrouted nets {figures['unrouted_nets']}, router DRC violations {drc}")
    if figures["unrouted_nets"]:
        errors.append(f"{run}: {figures['unrouted_nets']} unrouted nets")
    if drc:
        errors.append(f"{run}: {drc} router DRC violations")
    return errors


def main(arguments):
    if not arguments:
        print("usage: figures.py RUN=REPORT_DIR ...", file=sys.stderr)
        return 2
    errors = []
    for argument in arguments:
        run, _, report_dir = argument.partition("=")
        if not report_dir:
            errors.append(f"cannot parse argument '{argument}'")
            continue
        errors += check(run, report_dir)
    for error in errors:
        print(f"FAIL {error}")
    print(f"layout: {len(arguments)} runs, {'FAIL' if errors else 'pass'}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
