# =============================================================================
# test_header.py
# Register header checked against the register tables
# =============================================================================

import re
import shutil
import subprocess
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[3]
SPEC = ROOT / "doc" / "interface.rst"
HEADER = ROOT / "include" / "jj_dsp_regs.h"
PREFIX = "JJ_DSP_"

# Names given to fields that the register table leaves unnamed
UNNAMED = {
    ("ID", "0x4A4A"): "CODE",
    ("IRQ_MASK", ""): "ENABLE",
    ("GAIN_OVR", "codes of pairs 0..3"): "CODE",
    ("OVL_FLAGS", "last-window flag per pair"): "PAIR",
    ("OVL_EVENTS", "overload windows"): "COUNT",
    ("GAIN_CODE", "live gain codes"): "CODE",
    ("PHASE_CODE", "live phase code"): "VALUE",
    ("PATH_BREAKS", "decoder path breaks"): "COUNT",
    ("ADAPT_CTRL", "DFE class enables"): "DFE",
    ("LEAK", "DFE tail"): "DFE",
    ("ADAPT_STATUS", "stage of the main count"): "STAGE",
    ("LINK_TIME", "clocks from leaving idle to the last link-up"): "CLOCKS",
    ("TIMING_STATUS", "frequency integrator f"): "FREQ",
    ("DESKEW_MAP", "applied map in the PAIR_MAP layout"): "MAP",
    ("DESKEW_MAP", "reference pair"): "REF",
    ("DESKEW_SKEW", "applied skews in the SKEW layout"): "SKEW",
    ("MON_STATUS", "impulse flag"): "IMP_FLAG",
    ("MON_STATUS", "mse_alarm per pair"): "MSE_ALARM",
    ("MON_STATUS", "bad windows"): "BAD_WINDOWS",
    ("MON_EVENTS", "propagation runs"): "PROP_RUNS",
    ("MON_ALARMS", "link fails"): "LINK_FAILS",
    ("MON_ALARMS", "MSE alarms"): "MSE_ALARMS",
    ("BIN_STATUS", "bin of pairs 0..3 at the last load"): "BIN",
    ("LINE_LEVEL", "line levels L_p at the last load"): "LEVEL",
    ("OVL_MIN", "minimum-gain overload events"): "COUNT",
    ("SEARCH_CFG", "forced class of pairs 0..3"): "CLASS",
    ("SEARCH_CFG", "force_en per pair"): "FORCE_EN",
    ("CLASS_STATUS", "entry of pairs 0..3 at the last load"): "ENTRY",
    ("CLASS_STATUS", "search running"): "SEARCH_RUNNING",
}

# Wording between the fields of a row, with the constant each one defines, if any
WORDING = {
    ("COMMIT", r"reads 0"): None,
    ("OVL_EVENTS", r"saturating"): None,
    ("PATH_BREAKS", r"saturating"): None,
    ("STEP_TIME", r"units of (\d+) clocks"): "UNIT",
    ("LEAK", r"0 for no leak"): None,
    ("ADAPT_STATUS", r"(\d+) in data mode"): "STAGE_DATA",
    ("SEQ_COUNT", r"saturating"): None,
    ("TIMING_STATUS", r"sign extended"): None,
    ("MON_EVENTS", r"saturating"): None,
    ("MON_ALARMS", r"saturating"): None,
    ("OVL_MIN", r"saturating"): None,
    ("CORR_01", r"each signed"): None,
    ("CORR_23", r"each signed"): None,
    ("SEARCH_CFG", r"units of (\d+) clocks"): "SETTLE_UNIT",
}

# Parentheses that describe the values of a field, with the constant each one defines
VALUE_WORDING = {
    ("CLASS_STATUS", r"0 to 7 class, (\d+) lock entry"): "ENTRY_LOCK",
}

NUMBER = r"0x[0-9A-Fa-f_]+|\d+"


# -----------------------------------------------------------------------------
# Specification parsing
# -----------------------------------------------------------------------------


def to_int(text):
    return int(text.replace("_", ""), 0)


def section(text, title):
    lines = text.splitlines()
    for index, line in enumerate(lines):
        if line.strip() == title and set(lines[index + 1].strip()) == {"-"}:
            body = []
            for later in lines[index + 2:]:
                if re.match(r"^\d+\.\d+ ", later) or re.match(r"^\d+ [A-Z]", later):
                    break
                body.append(later)
            return body
    raise AssertionError(f"section {title!r} not found in {SPEC}")


def simple_table(lines):
    """Rows of the first reStructuredText simple table, continuation lines joined.

    A cell runs up to the start of the next column, so a name one character wider
    than its column (TIMING_STATUS in the register map) is still read whole.
    """
    borders = [index for index, line in enumerate(lines) if re.fullmatch(r"=+( +=+)+", line.strip())]
    assert len(borders) >= 3, "table borders not found"
    border = lines[borders[0]]
    starts = [match.start() for match in re.finditer(r"=+", border)]
    spans = list(zip(starts, starts[1:] + [None]))
    rows = []
    for line in lines[borders[1] + 1:borders[2]]:
        if not line.strip():
            continue
        cells = [line[start:end].strip() if end else line[start:].strip() for start, end in spans]
        if cells[0]:
            rows.append(cells)
        else:
            assert rows, f"continuation line without a row: {line!r}"
            for column, cell in enumerate(cells):
                if cell:
                    rows[-1][column] = (rows[-1][column] + " " + cell).strip()
    return rows


def split_items(text):
    items, depth, current = [], 0, ""
    for char in text:
        depth += char in "([" 
        depth -= char in ")]"
        if char == "," and depth == 0:
            items.append(current.strip())
            current = ""
        else:
            current += char
    items.append(current.strip())
    return [item for item in items if item]


def bit_range(text):
    match = re.fullmatch(r"\[(\d+)(?::(\d+))?\]", text)
    assert match, f"unparsed bit range {text!r}"
    high = int(match.group(1))
    low = int(match.group(2)) if match.group(2) else high
    return high, low


def wording(register, item):
    """Constant defined by wording without a bit range; unknown wording fails."""
    for (name, pattern), constant in WORDING.items():
        match = re.fullmatch(pattern, item)
        if name == register and match:
            return (constant, to_int(match.group(1))) if constant else None
    raise AssertionError(f"{register}: unparsed wording {item!r}")


def parenthesis(register, text):
    """Reset value and named value given in one parenthesis."""
    reset = re.fullmatch(rf"({NUMBER})", text)
    named_reset = re.fullmatch(rf"({NUMBER}), ([a-z]+)", text)
    named = re.fullmatch(rf"({NUMBER}) = ([A-Za-z]+)", text)
    if reset:
        return to_int(reset.group(1)), None
    if named_reset:
        return to_int(named_reset.group(1)), (named_reset.group(2), to_int(named_reset.group(1)))
    if named:
        return None, (named.group(2), to_int(named.group(1)))
    raise AssertionError(f"{register}: unparsed parenthesis {text!r}")


def parse_fields(register, text):
    """Fields (name, high, low, constant), the register reset value and named values."""
    fields, pending, resets, values = [], [], [], {}
    for item in split_items(text):
        ranges = re.findall(r"\[\d+(?::\d+)?\]", item)
        if not ranges:
            # wording after a field may end in that field's reset value
            trailing = re.fullmatch(rf"(.*\S) \(({NUMBER})\)", item)
            if trailing and fields:
                resets.append((to_int(trailing.group(2)), fields[-1][2]))
                item = trailing.group(1)
            constant = wording(register, item)
            if constant:
                values[constant[0]] = constant[1]
            continue
        description = re.sub(r"^(\s*\[\d+(?::\d+)?\]\s*)+", "", item)
        numbers, names = [], []
        for inside in re.findall(r"\(([^)]*)\)", description):
            described = [(constant, match) for (name, pattern), constant in VALUE_WORDING.items()
                         if name == register for match in [re.fullmatch(pattern, inside)] if match]
            if described:
                values[described[0][0]] = to_int(described[0][1].group(1))
                continue
            number, name = parenthesis(register, inside)
            if number is not None:
                numbers.append(number)
            if name:
                names.append(name)
        description = re.sub(r"\([^)]*\)", "", description).strip()
        spans = [bit_range(one) for one in ranges]
        if not description and register not in {key[0] for key in UNNAMED if key[1] == ""}:
            pending.extend(spans)
            continue
        spans = pending + spans
        pending = []

        named = []
        if len(spans) > 1:
            assert (register, description) in UNNAMED, f"{register}: unnamed group {description!r}"
            base = UNNAMED[(register, description)]
            named = [(f"{base}_{index}", high, low, None) for index, (high, low) in enumerate(spans)]
        else:
            high, low = spans[0]
            per_bit = re.fullmatch(r"([a-z][a-z0-9]*)_(\d+)\.\.(\d+)", description)
            word = re.fullmatch(r"([A-Za-z][A-Za-z0-9_]*)", description)
            numbered = re.fullmatch(r"([A-Za-z][A-Za-z0-9_]*) (\d+)", description)
            constant = re.fullmatch(rf"([A-Za-z][A-Za-z0-9_]*) ({NUMBER})", description)
            if per_bit:
                first, last = int(per_bit.group(2)), int(per_bit.group(3))
                assert last - first == high - low, f"{register}: {description!r} width"
                named = [(f"{per_bit.group(1)}_{first + bit}", low + bit, low + bit, None)
                         for bit in range(high - low + 1)]
            elif constant and not numbered:
                named = [(constant.group(1), high, low, to_int(constant.group(2)))]
            elif numbered:
                named = [(f"{numbered.group(1)}_{numbered.group(2)}", high, low, None)]
            elif word:
                named = [(word.group(1), high, low, None)]
            elif re.fullmatch(NUMBER, description):
                assert (register, description) in UNNAMED, f"{register}: constant {description!r}"
                named = [(UNNAMED[(register, description)], high, low, to_int(description))]
            else:
                assert (register, description) in UNNAMED, f"{register}: unparsed field {item!r}"
                named = [(UNNAMED[(register, description)], high, low, None)]
        fields.extend(named)
        for number in numbers:
            resets.append((number, named[0][2]))
        for name, value in names:
            assert len(named) == 1, f"{register}: named value {name!r} of a field group"
            values[f"{named[0][0].upper()}_{name.upper()}"] = value
    assert not pending, f"{register}: bit ranges without a description"

    if not resets:
        reset = None
    elif len(resets) == 1:
        reset = resets[0][0]
    else:
        reset = sum(value << low for value, low in resets)
    return fields, reset, values


def spec_registers():
    rows = simple_table(section(SPEC.read_text(), "9.3 Register map"))
    registers = []
    for offset, name, access, domain, text in rows:
        same = re.fullmatch(rf"Fields as ([A-Z_]+) \(({NUMBER})\)", text)
        if same:
            earlier = [register for register in registers if register["name"] == same.group(1)]
            assert earlier, f"{name}: fields of {same.group(1)} not parsed before"
            fields, reset, values = earlier[0]["fields"], to_int(same.group(2)), {}
        else:
            fields, reset, values = parse_fields(name, text)
        assert fields, f"{name}: no fields parsed"
        registers.append({"offset": to_int(offset), "name": name, "access": access,
                          "domain": domain, "fields": fields, "reset": reset, "values": values})
    return registers


def spec_window():
    lines = section(SPEC.read_text(), "9.4 Coefficient window")
    text = " ".join(lines)
    window = re.search(rf"from ({NUMBER}) to ({NUMBER})", text)
    index = re.search(r"w = paddr\[(\d+):(\d+)\] selects class w\[(\d+):(\d+)\], physical pair "
                      r"w\[(\d+):(\d+)\] and tap w\[(\d+):(\d+)\]", text)
    assert window and index, "window sentence not parsed"
    word_low = int(index.group(2))
    positions = {}
    for name, high, low in (("CLASS", 3, 4), ("PAIR", 5, 6), ("TAP", 7, 8)):
        positions[name] = (int(index.group(high)) + word_low, int(index.group(low)) + word_low)
    classes = []
    for number, filter_name, taps, width, signed, reset in simple_table(lines):
        classes.append({"number": int(number), "name": filter_name.split()[-1].upper(),
                        "taps": taps, "width": int(width), "signed": signed == "yes",
                        "reset": reset})
    return to_int(window.group(1)), to_int(window.group(2)), positions, classes


def window_expectations():
    base, last, positions, classes = spec_window()
    expected = {"COEF_BASE": base, "COEF_LAST": last}
    for name, (high, low) in positions.items():
        expected[f"COEF_{name}_SHIFT"] = low
        expected[f"COEF_{name}_MASK"] = ((1 << (high - low + 1)) - 1) << low
    for entry in classes:
        name, taps = entry["name"], entry["taps"]
        key = f"COEF_{name}"
        expected[key] = entry["number"]
        expected[f"{key}_WIDTH"] = entry["width"]
        expected[f"{key}_SIGNED"] = int(entry["signed"])

        taps = re.sub(r"\((?!EDGE|REACH)[^)]*\)", "", taps).strip()
        variants = re.fullmatch(r"(\d+) to (\d+) \(EDGE\), (\d+) \(REACH\)", taps)
        span = re.fullmatch(r"(\d+) to (\d+)", taps)
        single = re.fullmatch(r"(\d+)", taps)
        nested = re.fullmatch(r"\[(\d+):(\d+)\] path (\d+) to (\d+), \[(\d+):(\d+)\] tap", taps)
        if variants:
            expected[f"{key}_FIRST"] = int(variants.group(1))
            expected[f"{key}_LAST_EDGE"] = int(variants.group(2))
            expected[f"{key}_LAST_REACH"] = int(variants.group(3))
        elif span:
            expected[f"{key}_FIRST"] = int(span.group(1))
            expected[f"{key}_LAST"] = int(span.group(2))
        elif single:
            expected[f"{key}_FIRST"] = expected[f"{key}_LAST"] = int(single.group(1))
        elif nested:
            path_high, path_low, tap_high, tap_low = (int(nested.group(group)) for group in (1, 2, 5, 6))
            expected[f"{key}_PATH_SHIFT"] = path_low
            expected[f"{key}_PATH_MASK"] = ((1 << (path_high - path_low + 1)) - 1) << path_low
            expected[f"{key}_PATH_FIRST"] = int(nested.group(3))
            expected[f"{key}_PATH_LAST"] = int(nested.group(4))
            expected[f"{key}_TAP_MASK"] = ((1 << (tap_high - tap_low + 1)) - 1) << tap_low
        else:
            raise AssertionError(f"unparsed tap field {entry['taps']!r}")

        reset = entry["reset"]
        at_tap = re.fullmatch(rf"tap (\d+): ({NUMBER})", reset)
        if at_tap:
            expected[f"{key}_RESET_TAP"] = int(at_tap.group(1))
            expected[f"{key}_RESET"] = to_int(at_tap.group(2))
        else:
            assert re.fullmatch(NUMBER, reset), f"unparsed reset {reset!r}"
            expected[f"{key}_RESET"] = to_int(reset)
    return expected, base, positions


def register_expectations():
    expected = {}
    for register in spec_registers():
        name = register["name"]
        expected[f"{name}_OFFSET"] = register["offset"]
        if register["reset"] is not None:
            expected[f"{name}_RESET"] = register["reset"]
        for field, high, low, constant in register["fields"]:
            key = f"{name}_{field.upper()}"
            expected[f"{key}_SHIFT"] = low
            expected[f"{key}_MASK"] = ((1 << (high - low + 1)) - 1) << low
            if constant is not None:
                expected[f"{key}_VALUE"] = constant
        for value_name, value in register["values"].items():
            expected[f"{name}_{value_name}"] = value
    return expected


# -----------------------------------------------------------------------------
# Header evaluation
# -----------------------------------------------------------------------------


def evaluate(tmp_path, expressions):
    """Values of C expressions, compiled against the header with cc."""
    compiler = shutil.which("cc")
    assert compiler, "cc not found"
    lines = [f'#include "{HEADER.name}"', "#include <stdio.h>", "int main(void) {"]
    for label, expression in expressions.items():
        lines.append(f'  printf("%s %llu\\n", "{label}", (unsigned long long)({expression}));')
    lines += ["  return 0;", "}"]
    source = tmp_path / "print_macros.c"
    source.write_text("\n".join(lines) + "\n")
    binary = tmp_path / "print_macros"
    build = subprocess.run([compiler, "-std=c99", "-Wall", "-Wextra", "-Werror", "-I",
                            str(HEADER.parent), str(source), "-o", str(binary)],
                           capture_output=True, text=True)
    assert build.returncode == 0, build.stderr
    run = subprocess.run([str(binary)], capture_output=True, text=True, check=True)
    values = {}
    for line in run.stdout.splitlines():
        label, value = line.split()
        values[label] = int(value)
    assert set(values) == set(expressions)
    return values


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------


def test_register_table_parsed():
    registers = spec_registers()
    offsets = [register["offset"] for register in registers]
    assert len(registers) >= 20
    assert len(set(offsets)) == len(offsets)
    assert all(offset % 4 == 0 for offset in offsets)


def test_new_rows_parsed():
    registers = {register["name"]: register for register in spec_registers()}
    expected = register_expectations()
    for name in ("ADAPT_CTRL", "STEP_TIME", "STEP_FFE", "STEP_GAIN", "STEP_ECHO", "STEP_NEXT",
                 "STEP_DFE", "STEP_DC", "LEAK", "ADAPT_STATUS"):
        assert name in registers, f"{name} missing from the register table"
    for name in ("ADAPT_CTRL", "STEP_TIME", "STEP_FFE", "STEP_GAIN", "STEP_DC", "LEAK"):
        assert f"{name}_RESET" in expected, f"{name}: no reset value parsed"
    assert "FREEZE_DC_MASK" in expected
    assert "ADAPT_CTRL_MODE_DECISION" in expected
    assert "ADAPT_STATUS_STAGE_DATA" in expected


def test_link_rows_parsed():
    registers = {register["name"]: register for register in spec_registers()}
    expected = register_expectations()
    configuration = ("TIMING_CFG", "SEQ_CFG", "SEQ_TIMEOUT0", "SEQ_TIMEOUT1", "SEQ_DWELL",
                     "SEQ_THRESH0", "SEQ_THRESH1", "SEQ_AGC", "DESKEW_CFG")
    status = ("SEQ_STATUS", "SEQ_COUNT", "LINK_TIME", "TIMING_STATUS", "MSE_01", "MSE_23",
              "DESKEW_MAP", "DESKEW_SKEW")
    for name in configuration + status:
        assert name in registers, f"{name} missing from the register table"
    for name in configuration:
        assert registers[name]["access"] == "RW" and registers[name]["domain"] == "shadow", name
        assert f"{name}_RESET" in expected, f"{name}: no reset value parsed"
    for name in status:
        assert registers[name]["access"] == "RO" and registers[name]["domain"] == "core", name
    for key in ("CTRL_AUTO_MASK", "CTRL_TIMING_EN_MASK", "COMMIT_RETRAIN_MASK",
                "IRQ_STATUS_STARTUP_FAIL_MASK", "SEQ_TIMEOUT1_ATTEMPT_MASK", "TIMING_STATUS_FREQ_MASK"):
        assert key in expected, f"{key} not parsed"
    assert expected["CTRL_RESET"] == 1 << expected["CTRL_AUTO_SHIFT"]
    assert expected["IRQ_MASK_ENABLE_MASK"] == (1 << 9) - 1


def test_monitor_rows_parsed():
    registers = {register["name"]: register for register in spec_registers()}
    expected = register_expectations()
    for name in ("MON_CFG", "MON_THRESH"):
        assert registers[name]["access"] == "RW" and registers[name]["domain"] == "shadow", name
        assert f"{name}_RESET" in expected, f"{name}: no reset value parsed"
    for name in ("MON_STATUS", "MON_EVENTS", "MON_ALARMS"):
        assert registers[name]["access"] == "RO" and registers[name]["domain"] == "core", name
    for key in ("COMMIT_CLEAR_MASK", "IRQ_STATUS_IMPULSE_MASK", "IRQ_STATUS_PROPAGATION_MASK",
                "IRQ_STATUS_MSE_ALARM_MASK", "MON_CFG_IMP_EN_MASK", "MON_STATUS_BAD_WINDOWS_MASK",
                "MON_EVENTS_PROP_RUNS_MASK", "MON_ALARMS_MSE_ALARMS_MASK"):
        assert key in expected, f"{key} not parsed"
    fields = dict(imp_level=48, imp_count=8, imp_length=96, prop_run=8, imp_en=1)
    assert expected["MON_CFG_RESET"] == sum(
        value << expected[f"MON_CFG_{name.upper()}_SHIFT"] for name, value in fields.items())


def test_far_end_rows_parsed():
    registers = {register["name"]: register for register in spec_registers()}
    expected = register_expectations()
    for name in ("SEQ_FAREND", "BIN_THRESH0", "BIN_THRESH1"):
        assert registers[name]["access"] == "RW" and registers[name]["domain"] == "shadow", name
    for name in ("BIN_STATUS", "LINE_LEVEL", "OVL_MIN", "CORR_01", "CORR_23"):
        assert registers[name]["access"] == "RO" and registers[name]["domain"] == "core", name
    assert expected["SEQ_FAREND_RESET"] == (24 << 16) | 160
    # the threshold resets depend on the variant, so the table gives none
    assert "BIN_THRESH0_RESET" not in expected and "BIN_THRESH1_RESET" not in expected
    for key in ("IRQ_STATUS_OVL_MIN_MASK", "SEQ_STATUS_JOIN_MASK", "SEQ_STATUS_TX_READY_MASK",
                "BIN_THRESH1_FORCE_EN_MASK", "BIN_STATUS_BIN_3_MASK", "LINE_LEVEL_LEVEL_3_MASK",
                "OVL_MIN_COUNT_MASK", "CORR_23_CORR_3_MASK"):
        assert key in expected, f"{key} not parsed"


def test_sequencer_phases_match_package(tmp_path):
    package = (ROOT / "rtl" / "pkg" / "jj_pkg.sv").read_text()
    phases = dict(re.findall(r"Phase([A-Z][a-z]+)\s*=\s*3'd(\d)", package))
    assert len(phases) == 8, f"seq_phase_e not parsed: {phases}"
    names = {name.upper(): f"{PREFIX}SEQ_STATUS_PHASE_{name.upper()}" for name in phases}
    values = evaluate(tmp_path, names)
    for name, number in phases.items():
        assert values[name.upper()] == int(number), f"phase {name}"


def test_error_modes_match_package(tmp_path):
    package = (ROOT / "rtl" / "pkg" / "jj_pkg.sv").read_text()
    modes = dict(re.findall(r"Err([A-Z][a-z]+)\s*=\s*2'd(\d)", package))
    assert set(modes) == {"Zero", "Reference", "Decision"}, f"err_mode_e not parsed: {modes}"
    names = {f"mode_{mode.upper()}": f"{PREFIX}ADAPT_CTRL_MODE_{mode.upper()}" for mode in modes}
    values = evaluate(tmp_path, names)
    for mode, number in modes.items():
        assert values[f"mode_{mode.upper()}"] == int(number), f"mode {mode}"


def test_register_macros(tmp_path):
    expected = register_expectations()
    values = evaluate(tmp_path, {name: PREFIX + name for name in expected})
    wrong = {name: (values[name], value) for name, value in expected.items() if values[name] != value}
    assert not wrong, f"header differs from the register table: {wrong}"


def test_no_extra_registers():
    defined = set(re.findall(rf"#define {PREFIX}(\w+)_OFFSET\b", HEADER.read_text()))
    specified = {register["name"] for register in spec_registers()}
    assert defined == specified


def test_window_macros(tmp_path):
    expected, _, _ = window_expectations()
    values = evaluate(tmp_path, {name: PREFIX + name for name in expected})
    wrong = {name: (values[name], value) for name, value in expected.items() if values[name] != value}
    assert not wrong, f"header differs from the coefficient window: {wrong}"


@pytest.mark.parametrize("cls,pair,tap", [(0, 0, 0), (0, 3, 15), (1, 2, 0), (2, 1, 191),
                                           (3, 3, 2 * 64 + 63), (4, 0, 16), (7, 3, 255)])
def test_window_address(tmp_path, cls, pair, tap):
    _, base, positions = window_expectations()
    address = base
    for name, value in (("CLASS", cls), ("PAIR", pair), ("TAP", tap)):
        address |= value << positions[name][1]
    values = evaluate(tmp_path, {"address": f"{PREFIX}COEF_ADDR({cls}, {pair}, {tap})",
                                 "next": f"{PREFIX}COEF_NEXT_TAP({tap // 64}, {tap % 64})"})
    assert values["address"] == address
    assert values["next"] == tap


def test_search_rows_parsed():
    registers = {register["name"]: register for register in spec_registers()}
    expected = register_expectations()
    for name in ("TIMING_CFG1", "SEARCH_CFG"):
        assert registers[name]["access"] == "RW" and registers[name]["domain"] == "shadow", name
        assert f"{name}_RESET" in expected, f"{name}: no reset value parsed"
    assert registers["CLASS_STATUS"]["access"] == "RO"
    assert registers["CLASS_STATUS"]["domain"] == "core"
    assert expected["TIMING_CFG1_RESET"] == 0
    assert expected["SEARCH_CFG_RESET"] == 8 << expected["SEARCH_CFG_SETTLE_SHIFT"]
    assert expected["SEARCH_CFG_SETTLE_UNIT"] == 8
    assert expected["CLASS_STATUS_ENTRY_LOCK"] == 8
    assert expected["STEP_ECHO_RESET"] == 0xA743
    assert expected["STEP_NEXT_RESET"] == 0xA865
    for key in ("CTRL_FIVE_LEVEL_MASK", "TIMING_CFG1_RHO_TRK_MASK", "SEARCH_CFG_CLASS_3_MASK",
                "SEARCH_CFG_FORCE_EN_MASK", "CLASS_STATUS_ENTRY_3_MASK",
                "CLASS_STATUS_SEARCH_RUNNING_MASK"):
        assert key in expected, f"{key} not parsed"
