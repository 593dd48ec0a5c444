# ============================================================================
# activity.py  Switching activity of the top-level transmits
# ============================================================================

import argparse
import os
import re
import sys
from pathlib import Path

DV = Path(__file__).resolve().parent.parent
REPO = DV.parent
ACTIVITY_DIR = REPO / "build" / "activity"

# The activity build keeps its own folder, coverage data and trace setting,
# so the test build under build/sim is left alone. These must be set before
# the simulation helpers are imported.
os.environ["GMB_COVERAGE"] = "0"
os.environ["GMB_COVERAGE_DIR"] = str(ACTIVITY_DIR / "coverage")
os.environ["WAVES"] = "1"
sys.path[:0] = [str(DV), str(DV / "top")]

import cocotb_tools.runner  # noqa: E402

import simulation  # noqa: E402
from tb import top_build  # noqa: E402
from tb.env import CLOCK_PERIOD_PS  # noqa: E402

BUILD = "gmb_bf64"
TRACE_SCOPES = DV / "activity" / "trace_scopes.vlt"

# Transmits, by test case: test module and description. The IQ transmit is
# the RF transmit with the demodulator's settings of its test module.
TRANSMITS = {
    "single_transmit":   ("test_top",    "RF"),
    "iq24_decimation_2": ("test_top_iq", "IQ24 D = 2"),
}

# Ports of the build that bound the transmit
DUT_SCOPE = ("gmb_tb_top", "u_dut")
TRIGGER = "i_trig_valid"
INTERRUPT = "o_irq"
GATE_CLOCK = "o_gclk"
GATE_ENABLE = "enable"
TIME_UNITS_PS = {"1ps": 1, "1ns": 1000, "10ps": 10, "100ps": 100}


# ============================================================================
# Simulation
# ============================================================================


def simulate(jobs, transmits):
    """Build the traced testbench once, run each transmit and return its dump."""
    simulation.BUILD = ACTIVITY_DIR
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = jobs
    sources = simulation.design_sources(BUILD) + top_build.TB_SOURCES
    runner = simulation.build(
        top_build.TOPLEVEL,
        sources,
        name=f"top_{BUILD}",
        build_args=top_build.TB_BUILD_ARGS + [str(TRACE_SCOPES)],
    )
    dumps = {}
    for testcase in transmits:
        test_module = TRANSMITS[testcase][0]
        simulation.run(runner, top_build.TOPLEVEL, test_module, testcase=testcase,
                       extra_env={"GMB_TB_BUILD": BUILD})
        dump = ACTIVITY_DIR / f"top_{BUILD}" / "runs" / f"top_{BUILD}_{testcase}" / "dump.vcd"
        if not dump.is_file():
            raise SystemExit(f"error: the run of {testcase} left no dump at {dump}")
        dumps[testcase] = dump
    return dumps


# ============================================================================
# Transmit span
# ============================================================================


def read_header(stream):
    """Header lines up to $enddefinitions, the time step in ps and the code
    of every signal by scope path."""
    header = []
    codes = {}
    scopes = []
    timescale = None
    for line in stream:
        header.append(line)
        words = line.split()
        if not words:
            continue
        if words[0] == "$timescale":
            unit = "".join(word for word in words[1:] if word != "$end") or next(stream).strip()
            if unit not in TIME_UNITS_PS:
                raise SystemExit(f"error: time scale {unit} of the dump is not handled")
            timescale = TIME_UNITS_PS[unit]
        elif words[0] == "$scope":
            scopes.append(words[2])
        elif words[0] == "$upscope":
            scopes.pop()
        elif words[0] == "$var":
            codes[(*scopes, words[4])] = words[3]
        elif words[0] == "$enddefinitions":
            if timescale is None:
                raise SystemExit("error: the dump has no $timescale")
            return header, timescale, codes
    raise SystemExit("error: the dump has no $enddefinitions")


ELEMENT = re.compile(r"^(\w+)((?:\[\d+\])+)$")
RANGE = re.compile(r"^\[(\d+):(\d+)\]$")


def flatten_arrays(header):
    """Rename the elements of unpacked arrays to bit ranges of one vector.

    Synthesis flattens an unpacked array port into one vector with element
    0 at the most significant end, and the trace names each element apart,
    so the elements are given their place in that vector. Every array is
    taken as declared with C-style sizes, as the RTL does.
    """
    arrays = {}
    scopes = []
    parsed = []
    for line in header:
        words = line.split()
        item = None
        if words and words[0] == "$scope":
            scopes.append(words[2])
        elif words and words[0] == "$upscope":
            scopes.pop()
        elif words and words[0] == "$var":
            match = ELEMENT.match(words[4])
            if match:
                indices = tuple(int(index) for index in re.findall(r"\d+", match.group(2)))
                item = ((*scopes, match.group(1)), indices, int(words[2]), words)
                shape = arrays.setdefault(item[0], [item[2], [0] * len(indices)])
                if shape[0] != item[2] or len(shape[1]) != len(indices):
                    raise SystemExit(f"error: elements of {'/'.join(item[0])} differ in shape")
                shape[1] = [max(size, index + 1) for size, index in zip(shape[1], indices)]
        parsed.append((line, item))

    flattened = []
    for line, item in parsed:
        if item is None:
            flattened.append(line)
            continue
        key, indices, width, words = item
        sizes = arrays[key][1]
        linear = 0
        for size, index in zip(sizes, indices):
            linear = linear * size + index
        count = 1
        for size in sizes:
            count *= size
        low = (count - 1 - linear) * width
        if len(words) == 7 and RANGE.match(words[5]) and int(RANGE.match(words[5]).group(2)) != 0:
            raise SystemExit(f"error: {words[4]} of {'/'.join(key)} does not start at bit 0")
        flattened.append(f"$var {words[1]} {width} {words[3]} {key[-1]} [{low + width - 1}:{low}] $end\n")
    return flattened


def change(line):
    """Code and value of one value-change line, or None for anything else."""
    if line[0] in "01xzXZ":
        return line[1:].strip(), line[0]
    if line[0] in "bBrR":
        value, code = line.split()
        return code, value
    return None


def cut(dump, output):
    """Write the part of the dump from the trigger to the interrupt.

    The new dump starts with the value of every signal at the trigger, so
    that its activity covers the transmit alone. Returns the span in ps,
    the rising edges in it of every traced clock port of a unit, and the
    toggles and high time of the enable of every traced clock-gate wrapper.
    """
    with open(dump) as stream:
        header, timescale, codes = read_header(stream)
        clocks = {}
        for (*scope, name), code in codes.items():
            if name.endswith("clk") and len(scope) > len(DUT_SCOPE):
                clocks.setdefault(code, []).append(("/".join(scope), name))
        edges = dict.fromkeys(clocks, 0)

        # Wrappers hold the gated clock and the enable that the cell latches
        gates = {}
        for (*scope, name), code in codes.items():
            if name == GATE_ENABLE and (*scope, GATE_CLOCK) in codes:
                gates.setdefault(code, []).append("/".join(scope))
        toggles = dict.fromkeys(gates, 0)
        high = dict.fromkeys(gates, 0)
        rose = {}

        try:
            trigger = codes[(*DUT_SCOPE, TRIGGER)]
            interrupt = codes[(*DUT_SCOPE, INTERRUPT)]
        except KeyError as missing:
            raise SystemExit(f"error: {missing} is not traced in {dump}")

        values = {}
        time = 0
        start = None
        end = None
        out = None
        for line in stream:
            if line.startswith("#"):
                if start is not None and out is None:
                    out = open(output, "w")
                    out.writelines(flatten_arrays(header))
                    out.write(f"#{start}\n$dumpvars\n")
                    out.writelines(f"{value}{code}\n" if len(value) == 1 else f"{value} {code}\n"
                                   for code, value in values.items())
                    out.write("$end\n")
                    rose = {code: start for code in gates if values.get(code) == "1"}
                time = int(line[1:])
                if end is not None:
                    break
                if out is not None:
                    out.write(line)
                continue
            item = change(line)
            if item is None:
                continue
            code, value = item
            if out is not None:
                out.write(line)
                if code in edges and value == "1" and values.get(code) == "0":
                    edges[code] += 1
                if code in gates and value != values.get(code):
                    toggles[code] += 1
                    if value == "1":
                        rose[code] = time
                    elif code in rose:
                        high[code] += time - rose.pop(code)
            values[code] = value
            if start is None and code == trigger and value == "1":
                start = time
            elif start is not None and end is None and code == interrupt and value == "1" and time > start:
                end = time

        if out is None or end is None:
            if out is not None:
                out.close()
                Path(output).unlink()
            raise SystemExit(f"error: no trigger followed by an interrupt in {dump}")
        out.close()
    for code, since in rose.items():
        high[code] += end - since
    counts = sorted((scope, name, edges[code]) for code, ports in clocks.items() for scope, name in ports)
    enables = sorted((scope, toggles[code], high[code] * timescale) for code, scopes in gates.items()
                     for scope in scopes)
    return start * timescale, end * timescale, counts, enables


def write_activity(testcase, dump, folder):
    """Cut one dump into its activity file and write the span file beside it."""
    test_module, description = TRANSMITS[testcase]
    output = folder / f"{testcase}.vcd"
    start, end, counts, enables = cut(dump, output)
    cycles = (end - start) / CLOCK_PERIOD_PS
    lines = [f"test {test_module}.{testcase}", f"transmit {description}", f"build {BUILD}",
             f"start_ps {start}", f"end_ps {end}", f"cycles {cycles:.1f}"]
    lines += [f"clock {scope} {name} {count}" for scope, name, count in counts]
    lines += [f"enable {scope} {count} {time}" for scope, count, time in enables]
    output.with_suffix(".span").write_text("\n".join(lines) + "\n")
    print(f"activity: {output}, {test_module}.{testcase} on {BUILD}, "
          f"trigger at {start} ps to interrupt at {end} ps ({cycles:.1f} cycles)")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--output-dir", type=Path, default=ACTIVITY_DIR)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--dump", type=Path, help="cut this dump of the one transmit given, with no new simulation")
    parser.add_argument("transmits", nargs="*", default=list(TRANSMITS), help=", ".join(TRANSMITS))
    arguments = parser.parse_args()
    unknown = [name for name in arguments.transmits if name not in TRANSMITS]
    if unknown:
        parser.error(f"unknown transmit {', '.join(unknown)}")

    if arguments.dump:
        if len(arguments.transmits) != 1:
            parser.error("--dump takes exactly one transmit")
        dumps = {arguments.transmits[0]: arguments.dump}
    else:
        dumps = simulate(arguments.jobs, arguments.transmits)
    arguments.output_dir.mkdir(parents=True, exist_ok=True)
    for testcase, dump in dumps.items():
        write_activity(testcase, dump, arguments.output_dir)


if __name__ == "__main__":
    main()
