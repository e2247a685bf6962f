#!/usr/bin/env python3
"""Record the root table's port streams from the decoder's budget windows."""

import argparse
import os
import shlex
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", "..", ".."))

# The windows and plusargs of the growth testbench's budget tests
STREAMS = {
    "budget_1pct": {
        "windows": ["--windows", "20", "--density", "0.01", "--seed", "26"],
        "plusargs": ["+decode_budget=600", "+arrival=80"],
    },
    "budget_10pct": {
        "windows": ["--windows", "6", "--density", "0.10", "--seed", "27"],
        "plusargs": ["+window_budget=2700"],
    },
}
DEFINES = ["SMOKE_LANES=4", "SMOKE_TYPE=0", "SMOKE_DISTANCE=11", "ROOT_STREAM_RECORD"]
FILELISTS = ["rtl/amb_common.f", "rtl/amb_decoder.f"]
SOURCES = ["dv/unit/decoder/tb_grow_rate.sv", "dv/unit/decoder/tb_front_check.sv",
           "dv/unit/grow/tb_decoder_smoke.sv", "dv/unit/root/tb_root_stream_probe.sv"]
TEMPLATES = ("SIM", "SIM_FLAGS", "SIM_FILELIST", "SIM_DEFINE", "SIM_TOP", "SIM_SEED")


def template(name):
    """A simulator command template from the environment, or else from the Makefile."""
    value = os.environ.get(name, "").strip()
    if not value:
        result = subprocess.run(
            ["make", "-s", "--no-print-directory", "-C", ROOT, "--eval",
             "print-template-%: ; @echo '$($*)'", f"print-template-{name}"],
            capture_output=True, text=True, check=False)
        value = result.stdout.strip()
    if not value:
        sys.exit(f"record_root_streams: {name} is not set and the Makefile does not give it")
    return value


def expand(name, **fields):
    return [word.format(**fields) for word in shlex.split(template(name))]


def record(name, setting, work):
    folder = os.path.join(work, name)
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    windows = os.path.join(folder, "windows.txt")
    stream = os.path.join(folder, "stream.txt")

    # Write the windows with the reference model
    env = dict(os.environ)
    env["PYTHONPATH"] = os.pathsep.join(
        item for item in (os.path.join(ROOT, "dv", "model"), env.get("PYTHONPATH", "")) if item)
    print(f"record_root_streams: {name}: writing windows", flush=True)
    subprocess.run([sys.executable, os.path.join(ROOT, "dv", "unit", "grow", "gen_windows.py")]
                   + setting["windows"] + ["--out", windows], cwd=folder, env=env, check=True)

    # Run the decoder with the probe bound to its root table
    command = expand("SIM") + expand("SIM_FLAGS")
    for filelist in FILELISTS:
        command += expand("SIM_FILELIST", file=os.path.join(ROOT, filelist))
    for define in DEFINES:
        command += expand("SIM_DEFINE", define=define)
    command += [os.path.join(ROOT, source) for source in SOURCES]
    command += expand("SIM_TOP", top="tb_decoder_smoke") + expand("SIM_SEED", seed=1)
    command += [f"+windows={windows}", f"+root_stream={stream}"] + setting["plusargs"]
    print(f"record_root_streams: {name}: running the decoder testbench", flush=True)
    log = os.path.join(folder, "sim.log")
    with open(log, "w", encoding="utf-8") as handle:
        code = subprocess.run(command, cwd=folder, stdout=handle, stderr=subprocess.STDOUT,
                              check=False).returncode
    with open(log, encoding="utf-8", errors="replace") as handle:
        text = handle.read()
    if code != 0 or "\nPASS" not in text or "FAIL" in text:
        sys.exit(f"record_root_streams: {name}: the decoder testbench failed, see {log}")

    # Check that the stream is whole
    with open(stream, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    requests = sum(1 for line in lines if line.startswith("R "))
    closing = lines[-1].split() if lines else []
    if not closing or closing[0] != "X" or int(closing[2]) != requests:
        sys.exit(f"record_root_streams: {name}: the stream is cut short")
    flushes = sum(1 for line in lines if line.startswith("E "))
    print(f"record_root_streams: {name}: {requests} requests, {flushes} epochs", flush=True)
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", default=os.path.join(ROOT, "build", "root_streams"))
    parser.add_argument("--out", default=HERE)
    parser.add_argument("--streams", nargs="*", default=list(STREAMS))
    options = parser.parse_args()

    for name in options.streams:
        setting = STREAMS[name]
        lines = record(name, setting, options.work)
        path = os.path.join(options.out, f"{name}.txt")
        header = [
            f"# Root table port stream of the decoder testbench, {name}. Generated, do not edit.",
            "# Written by record_root_streams.py from gen_windows.py "
            + " ".join(setting["windows"]) + " with " + " ".join(setting["plusargs"]) + ".",
        ]
        with open(path, "w", encoding="utf-8") as handle:
            handle.write("\n".join(header + lines) + "\n")
        print(f"record_root_streams: {name}: written to {os.path.relpath(path, ROOT)}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
