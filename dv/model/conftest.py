"""Test options for the reference model."""


def pytest_addoption(parser):
    parser.addoption("--sweep", action="store_true", default=False,
                     help="run the long random sweeps")
