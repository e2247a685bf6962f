"""Logical error rate with correlation off and on."""

import math
from dataclasses import dataclass, field

from .calib import reset_table, with_correlated
from .generator import generate
from .instance import InstanceModel

Z_95 = 1.959964
OFF = "off"


def wilson(failures, runs, z=Z_95):
    """Wilson interval of a binomial rate, 95% by default."""
    rate = failures / runs
    centre = (rate + z ** 2 / (2 * runs)) / (1 + z ** 2 / runs)
    half = z * math.sqrt(rate * (1 - rate) / runs + z ** 2 / (4 * runs ** 2)) / (1 + z ** 2 / runs)
    return centre - half, centre + half


def mcnemar_one_sided(better, worse):
    """Exact one-sided McNemar p-value: the chance of at least 'better' of the discordant pairs."""
    total = better + worse
    if total == 0:
        return 1.0
    tail = sum(math.comb(total, k) for k in range(better, total + 1))
    return tail / 2 ** total


def paired_interval(better, worse, runs, z=Z_95):
    """Paired difference of two rates on the same runs, with its interval."""
    difference = (better - worse) / runs
    spread = math.sqrt(better + worse - (better - worse) ** 2 / runs) / runs
    return difference, difference - z * spread, difference + z * spread


@dataclass
class StudyResult:
    d: int
    rounds: int
    p_depol: float
    p_meas: float
    weights: tuple
    wrong: dict = field(default_factory=dict)
    overflows: dict = field(default_factory=dict)

    @property
    def runs(self):
        return len(self.wrong[OFF])

    def settings(self):
        return [OFF] + list(self.weights)

    def failures(self, setting):
        return sum(self.wrong[setting])

    def interval(self, setting):
        return wilson(self.failures(setting), self.runs)

    def discordant(self, reference, setting):
        """(runs that only the reference gets wrong, runs that only the setting gets wrong)."""
        pairs = list(zip(self.wrong[reference], self.wrong[setting]))
        return sum(1 for a, b in pairs if a and not b), sum(1 for a, b in pairs if b and not a)

    def lower(self, setting, reference=OFF):
        """Paired difference, its interval and the one-sided McNemar p-value against the reference."""
        better, worse = self.discordant(reference, setting)
        return paired_interval(better, worse, self.runs) + (mcnemar_one_sided(better, worse),)

    def separated(self, setting, reference=OFF):
        """The setting's interval lies wholly below the reference's."""
        return self.interval(setting)[1] < self.interval(reference)[0]


def run_study(d, runs, p_depol, p_meas, rounds=None, weights=(0, 1, 2), seed=0, report=None,
              report_every=500):
    """Decode the same memory experiments with correlation off and on for each W_c.

    The bases alternate between Z and X from run to run, so both graphs'
    logicals count. Every run uses the reset table, with W_c set for the
    runs with correlation on.
    """
    rounds = d if rounds is None else rounds
    result = StudyResult(d, rounds, p_depol, p_meas, tuple(weights))
    tables = {weight: with_correlated(reset_table(), weight) for weight in weights}
    for setting in result.settings():
        result.wrong[setting] = []
        result.overflows[setting] = 0
    for k in range(runs):
        basis = k % 2
        exp = generate(d, rounds, seed + k, init_basis=basis, final_basis=basis, p_depol=p_depol,
                       p_meas=p_meas)
        frames = exp.frames()

        # Decode once without correlation, then once per W_c
        for setting in result.settings():
            if setting == OFF:
                model = InstanceModel(d, basis)
            else:
                model = InstanceModel(d, basis, tables=tables[setting], correlate=True)
            model.feed_frames(frames)
            outcome = model.results()
            result.wrong[setting].append(outcome.final[1] != exp.logical)
            result.overflows[setting] += outcome.counters.get("MARK_OVERFLOWS", 0)
        if report is not None and (k + 1) % report_every == 0:
            counts = ", ".join(f"{s if s == OFF else f'W_c={s}'} {result.failures(s)}"
                               for s in result.settings())
            report(f"study d={d}: {k + 1} of {runs} runs, failures {counts}")
    return result


def format_study(result):
    lines = [f"d={result.d}, {result.rounds} rounds, depolarizing rate {result.p_depol}, "
             f"measurement rate {result.p_meas}, {result.runs} runs, reset table"]
    for setting in result.settings():
        low, high = result.interval(setting)
        name = OFF if setting == OFF else f"W_c={setting}"
        text = (f"  {name:<6} {result.failures(setting):>6} failures  rate {result.failures(setting) / result.runs:.4f}"
                f"  95% interval {low:.4f} to {high:.4f}")
        if setting != OFF:
            difference, below, above, p_value = result.lower(setting)
            text += (f"  off minus on {difference:.4f} ({below:.4f} to {above:.4f})"
                     f"  McNemar p {p_value:.1e}  separate {'yes' if result.separated(setting) else 'no'}"
                     f"  overflows {result.overflows[setting]}")
        lines.append(text)
    for first, second in zip(result.weights, result.weights[1:]):
        difference, below, above, first_lower = result.lower(first, second)
        second_lower = result.lower(second, first)[3]
        lines.append(f"  W_c={second} minus W_c={first} {difference:.4f} ({below:.4f} to {above:.4f})"
                     f"  McNemar p W_c={first} lower {first_lower:.1e}, W_c={second} lower {second_lower:.1e}")
    return "\n".join(lines)
