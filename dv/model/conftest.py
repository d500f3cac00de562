# Test configuration for the reference model
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))


def pytest_terminal_summary(terminalreporter):
    """Worst errors of the transcendental functions found by the vector unit tests."""
    worst = {}
    for module in list(sys.modules.values()):
        worst.update(getattr(module, "WORST_ULP", None) or {})
    if worst:
        terminalreporter.write_sep("-", "worst error against NumPy float64")
        for name in sorted(worst):
            terminalreporter.write_line(f"{name}: {worst[name]:.3f} ulp")
