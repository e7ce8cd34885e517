#!/usr/bin/env python3
"""Run the HDR top-level suite in parallel with the team's suite runner."""

import importlib.util
import os
import re
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
MONO_RUNNER = os.path.join(HERE, "..", "..", "tests", "run_suite.py")


def load_runner():
    # Load the mono runner under its own name, then point it at the HDR harness's summary lines
    spec = importlib.util.spec_from_file_location("run_suite", MONO_RUNNER)
    runner = importlib.util.module_from_spec(spec)
    sys.modules["run_suite"] = runner
    spec.loader.exec_module(runner)
    runner.PASS_LINE = re.compile(r"^dpl_hdr_tb: PASS\b", re.MULTILINE)
    runner.REFUSED_LINE = re.compile(r"^dpl_hdr_tb: REFUSED \((.*)\)$", re.MULTILINE)

    # Suite lines hold the options alone, so put the harness in front
    base_command = runner.command_for

    def command_for(words, binary, seed, coverage_dir=None, name=None):
        if words and words[0] != binary:
            words = [binary] + list(words)
        return base_command(words, binary, seed, coverage_dir, name)

    runner.command_for = command_for
    return runner


if __name__ == "__main__":
    sys.exit(load_runner().main())
