#!/usr/bin/env python3
# Layout check self-test

import sys
import tempfile
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import check_layout  # noqa: E402

PLATFORM = "ihp-sg13g2"


def write_block(root, name, model_slack, routed_slack, model_out="1.000"):
    reports = root / name / "reports" / PLATFORM / name / "base"
    reports.mkdir(parents=True)
    for side, slack, out in (("block", routed_slack, "1.000"), ("model", model_slack, model_out)):
        lines = ["ports 1 1", "input_transition 0.15"]
        for corner in check_layout.CORNERS:
            for kind in check_layout.CHECKS:
                lines.append(f"port i_run in {kind} {corner} {slack}")
                lines.append(f"port o_done out {kind} {corner} {out}")
        (reports / f"abstract_{side}.rpt").write_text("\n".join(lines) + "\n")
    return root / name


def instance(slack_in, slack_out="0.900"):
    unit = check_layout.Unit("amb_qec", PLATFORM)
    for corner in check_layout.CORNERS:
        for kind in check_layout.CHECKS:
            unit.blocks.append(["u_decoder_x", kind, corner, "in", slack_in, "5", "5", "a", "b"])
            unit.blocks.append(["u_decoder_x", kind, corner, "out", slack_out, "5", "5", "c", "d"])
    return unit


def margin_problems(folder, slack_in, slack_out="0.900"):
    macros, problems = check_layout.read_macro_margins([f"u_decoder_x={folder}"], PLATFORM)
    unit = instance(slack_in, slack_out)
    check_layout.check_margins(unit, macros)
    return problems + unit.problems


def main():
    cases = []
    with tempfile.TemporaryDirectory() as temporary:
        root = Path(temporary)

        # Take a model 0.05 ns optimistic at an input
        optimistic = write_block(root / "optimistic", "amb_decoder", "0.350", "0.300")
        cases.append(("slack under the optimism fails", margin_problems(optimistic, "0.0490"), True))
        cases.append(("slack at the optimism passes", margin_problems(optimistic, "0.0500"), False))
        cases.append(("slack over the optimism passes", margin_problems(optimistic, "0.1610"), False))

        # Take a model that is optimistic at an output alone
        output = write_block(root / "output", "amb_decoder", "0.300", "0.300", model_out="1.200")
        cases.append(("output optimism fails a path out", margin_problems(output, "0.5000", "0.1990"), True))
        cases.append(("output optimism passes a path in", margin_problems(output, "0.0100", "0.2000"), False))

        # Take a pessimistic model, which asks for no more than zero slack
        pessimistic = write_block(root / "pessimistic", "amb_decoder", "0.250", "0.300")
        cases.append(("pessimistic model passes zero slack", margin_problems(pessimistic, "0.0000"), False))
        cases.append(("pessimistic model fails negative slack", margin_problems(pessimistic, "-0.0010"), True))

        # Check that a missing path or check fails
        unbounded = write_block(root / "unbounded", "amb_decoder", "none", "0.300")
        cases.append(("port without a model path fails", margin_problems(unbounded, "1.0000"), True))
        cases.append(("block without a check fails", margin_problems(root / "missing" / "amb_decoder", "1.0000"), True))
        unit = instance("1.0000")
        check_layout.check_margins(unit, {})
        cases.append(("macro without --macro fails", unit.problems, True))

    failed = 0
    for label, problems, should_fail in cases:
        ok = bool(problems) == should_fail
        failed += not ok
        print(f"test_check_layout: {'PASS' if ok else 'FAIL'} {label}" + (f" ({problems[0]})" if problems else ""))
    print(f"test_check_layout: {'FAIL' if failed else 'PASS'}, {len(cases) - failed} of {len(cases)} cases")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
