import math

NUMBER = r"-?\d+(?:\.\d+)?(?:[eE][-+]?\d+)?"

CLOCK = "clk"
CLOCK_PERIOD = 2353.0  # ps, 425 MHz
# A slack this large means that no path was timed.
UNTIMED_SLACK = 1e6


class ReportError(Exception):
    pass


def negative(value):
    """True for a negative figure, also one that was printed as -0.0."""
    return value < 0 or math.copysign(1.0, value) < 0


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"{path}: report is missing")
    return path.read_text().splitlines()


def check_clock(path, clocks):
    """The report must name CLOCK alone, at the period of the requirements."""
    if list(clocks) != [CLOCK]:
        raise ReportError(f"{path}: clocks are {sorted(clocks)}, not {CLOCK} alone")
    if not math.isclose(clocks[CLOCK], CLOCK_PERIOD, abs_tol=1e-3):
        raise ReportError(f"{path}: {CLOCK} has a period of {clocks[CLOCK]} ps, not {CLOCK_PERIOD}")
    return clocks[CLOCK]
