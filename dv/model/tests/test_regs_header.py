"""The software register header against the register package, the specification's register
map and its generator."""
import os
import re
import shutil
import subprocess
import sys
import tempfile

sys.path.insert(0, os.path.join(os.path.dirname(__file__), ".."))
import fn_regs  # noqa: E402

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
HEADER = os.path.join(ROOT, "sw", "include", "fn_regs.h")
GENERATOR = os.path.join(ROOT, "sw", "gen_regs_header.py")
INTERFACE = os.path.join(ROOT, "doc", "interface.rst")
PACKAGE = os.path.join(ROOT, "rtl", "pkg", "fn_regs_pkg.sv")


def header_macros():
    macros = {}
    with open(HEADER) as handle:
        for line in handle:
            match = re.match(r"#define\s+(FN_\w+)\s+0x([0-9A-Fa-f]+)u\s*$", line)
            if match:
                macros[match.group(1)] = int(match.group(2), 16)
    return macros


def package_constants():
    """Every localparam of the register package, by name, with its value.

    Parsed here rather than through the generator, so that a constant the generator skips or
    misreads shows up as a difference."""
    with open(PACKAGE) as handle:
        text = re.sub(r"//[^\n]*", "", handle.read())
    constants = {}
    for name, value in re.findall(r"localparam\s[^=;]*?\b(\w+)\s*=\s*([^;]+);", text):
        value = value.strip().replace("_", "")
        based = re.fullmatch(r"(?:\d+)?'([hdb])([0-9A-Fa-f]+)", value)
        if based:
            constants[name] = int(based.group(2), {"h": 16, "d": 10, "b": 2}[based.group(1)])
        else:
            assert re.fullmatch(r"\d+", value), f"{name} = {value} is not a number"
            constants[name] = int(value)
    assert len(constants) == len(re.findall(r"\blocalparam\b", text))
    return constants


def c_name(name):
    """FN_ macro of a package constant: CtxBaseLo2 gives FN_CTX_BASE_LO2."""
    return "FN_" + re.sub(r"(?<=[a-z0-9])(?=[A-Z])", "_", name).upper()


def bit_fields(text, pattern):
    """Bit number to field text, from the fields column of a register table row."""
    return {int(bit): field.strip() for bit, field in re.findall(pattern, text)}


def list_tables(path, section):
    """Rows of the list tables under the given section title, each a list of cell texts."""
    with open(path) as handle:
        lines = handle.read().splitlines()
    start = lines.index(section)
    rows = []
    for line in lines[start + 2:]:
        if re.match(r"^\S", line) and rows:
            break
        row = re.match(r"^\s+\* - ?(.*)$", line)
        cell = re.match(r"^\s+- ?(.*)$", line)
        if row:
            rows.append([row.group(1)])
        elif cell and rows:
            rows[-1].append(cell.group(1))
        elif line.strip() and rows and not line.strip().startswith(".."):
            rows[-1][-1] += " " + line.strip()
    return rows[1:]


def expand(offsets_text, names_text):
    """(name, offset) pairs of one table row."""
    if " to " in offsets_text:
        first, last = (int(text, 16) for text in offsets_text.split(" to "))
        offsets = list(range(first, last + 4, 4))
    else:
        offsets = [int(text, 16) for text in offsets_text.split(", ")]
    names = [name.strip() for name in names_text.split(",")]
    ranged = re.fullmatch(r"([A-Z_]+?)(\d+) to \1(\d+)", names_text)
    if ranged:
        names = [f"{ranged.group(1)}{n}"
                 for n in range(int(ranged.group(2)), int(ranged.group(3)) + 1)]
    if len(names) == len(offsets):
        return list(zip(names, offsets))
    if 2 * len(names) == len(offsets):
        return [(f"{name}_{half}", offsets[2 * index + part]) for index, name in enumerate(names)
                for part, half in enumerate(("LO", "HI"))]
    assert len(names) == 1, f"cannot pair {names_text} with {offsets_text}"
    return [(f"{names[0]}{index}", offset) for index, offset in enumerate(offsets)]


def specification():
    """Registers of the specification: name to (offset, readable, reset value)."""
    registers = {}
    for section, context in (("Global registers", False), ("Context registers", True)):
        for offset_text, name_text, access, fields in list_tables(INTERFACE, section):
            reset = re.search(r"Reset (0x[0-9A-Fa-f]+|[\d,]+)", fields)
            value = int(reset.group(1).replace(",", ""), 0) if reset else 0
            if re.fullmatch(r"0x[0-9A-Fa-f]+", fields.strip()):
                value = int(fields, 16)
            readable = access.strip() != "WO"
            for name, offset in expand(offset_text, name_text):
                registers[("CTX." if context else "") + name] = (offset, readable,
                                                                 value if readable else 0)
    return registers


def test_header_is_generated_from_the_register_package():
    result = subprocess.run([sys.executable, GENERATOR, "--check"], capture_output=True,
                            text=True)
    assert result.returncode == 0, result.stderr
    with open(HEADER) as handle:
        assert "Generated by sw/gen_regs_header.py" in handle.read()


def test_model_register_map_is_the_specification():
    spec = specification()
    model = {name: (offset, readable, reset) for name, offset, readable, reset in fn_regs.GLOBAL}
    model.update({"CTX." + name: (offset, readable, reset)
                  for name, offset, readable, reset in fn_regs.CONTEXT})
    assert model == spec


def test_header_offsets_are_the_specification():
    macros = header_macros()
    assert (macros["FN_CTX_BANK_BASE0"], macros["FN_CTX_BANK_BASE1"]) == fn_regs.CTX_BANKS
    for name, (offset, _, _) in specification().items():
        if not name.startswith("CTX."):
            assert macros[f"FN_REG_{name}"] == offset, name
            continue
        name = name[4:]
        base = re.fullmatch(r"BASE(\d)_(LO|HI)", name)
        hmat = re.fullmatch(r"HMAT_(UPPER|LOWER)(\d+)", name)
        if base:
            header = macros[f"FN_CTX_BASE_{base.group(2)}2"] + 8 * (int(base.group(1)) - 2)
        elif hmat:
            header = macros[f"FN_CTX_HMAT_{hmat.group(1)}"] + 4 * int(hmat.group(2))
        else:
            macro = "FN_" + name if name.startswith("CTX_") else "FN_CTX_" + name
            header = macros[macro.replace("LSIZE", "LAYER_SIZE")]
        assert header == offset, name


def test_ctx_status_fields():
    rows = {row[1]: row[3] for row in list_tables(INTERFACE, "Context registers")}
    fields = re.findall(r"\[(\d+)(?::(\d+))?\] ([a-z ]+?)[,:.]", rows["CTX_STATUS"])
    names = {"state": "STATE", "epoch": "EPOCH", "active bank": "ACTIVE_BANK",
             "runnable program": "BANK_VALID", "drained": "DRAINED",
             "queue empty": "QUEUE_EMPTY"}
    documented = {names[name]: (int(low or high), int(high) - int(low or high) + 1)
                  for high, low, name in fields}
    assert documented == fn_regs.CTX_STATUS_FIELDS
    macros = header_macros()
    for key, (first, _) in fn_regs.CTX_STATUS_FIELDS.items():
        assert macros[f"FN_CTX_STATUS_{key}"] == first, key
    assert macros["FN_CTX_STATUS_RESET"] == fn_regs.CTX_STATUS_RESET == 0x007C0000


def test_ctx_status_drain_bits():
    counters = [[0] * 4 for _ in range(4)]
    assert fn_regs.ctx_status(counters=counters) >> 18 == 0x1F
    counters[2][3] = 1
    assert fn_regs.ctx_status(counters=counters) >> 18 == 0x1E
    assert fn_regs.ctx_status(queued=(0, 0, 3, 0), state=1, epoch=7) == \
        1 | 7 << 8 | 0b1011 << 19


def test_header_holds_every_package_constant():
    constants = package_constants()
    macros = header_macros()
    expected = {c_name(name): value for name, value in constants.items()}
    assert macros == expected


def test_header_registers_are_all_specified():
    spec = specification()
    macros = header_macros()
    globals_ = {f"FN_REG_{name}": offset for name, (offset, _, _) in spec.items()
                if not name.startswith("CTX.")}
    listed = {name: value for name, value in macros.items()
              if name.startswith("FN_REG_") and name != "FN_REG_ADDR_W"}
    assert listed == globals_
    offsets = {offset for name, (offset, _, _) in spec.items() if name.startswith("CTX.")}
    fields = ("FN_CTX_STATUS_", "FN_CTX_BANK_")
    for name, value in macros.items():
        if name.startswith("FN_CTX_") and not name.startswith(fields):
            assert value in offsets, name
    assert macros["FN_CTX_BANK_BYTES"] == macros["FN_CTX_BANK_BASE1"] - macros["FN_CTX_BANK_BASE0"]
    assert max(offsets) < macros["FN_CTX_BANK_BYTES"]
    assert macros["FN_NUM_BASE_REGS_FROM_HOST"] == \
        len([name for name in spec if re.fullmatch(r"CTX\.BASE\d_LO", name)])
    assert macros["FN_HMAT_ORDER_MAX"] == \
        len([name for name in spec if name.startswith("CTX.HMAT_UPPER")])


def test_header_values_and_bits_are_the_specification():
    spec = specification()
    macros = header_macros()
    assert macros["FN_ID_VALUE"] == spec["ID"][2]
    assert macros["FN_VERSION_VALUE"] == spec["VERSION"][2]
    fields = {row[1]: row[3] for table in ("Global registers", "Context registers")
              for row in list_tables(INTERFACE, table)}

    irq = bit_fields(fields["IRQ_STATUS"], r"\[(\d+)\] ([a-z0-9 ]+)")
    names = {"done": "DONE", "fault 0": "FAULT0", "fault 1": "FAULT1", "parked 0": "PARKED0",
             "parked 1": "PARKED1", "token committed": "TOKEN", "arm taken 0": "ARM_TAKEN0",
             "arm taken 1": "ARM_TAKEN1"}
    assert {macros["FN_IRQ_" + names[field]]: field for field in irq.values()} == irq
    assert macros["FN_NUM_IRQS"] == len(irq)

    arm = bit_fields(fields["ARM"].split("Read:")[1], r"\[(\d+)\] ([a-z ]+)")
    names = {"pending": "PENDING", "program loading": "LOADING",
             "a runnable program": "BANK_VALID", "active bank": "ACTIVE_BANK"}
    assert {macros["FN_ARM_" + names[field]]: field for field in arm.values()} == arm

    run = bit_fields(fields["RUN_CTRL"], r"[Bb]it (\d+) ([A-Z]+)")
    assert run == {macros["FN_RUN_CTRL_START"]: "START", macros["FN_RUN_CTRL_STOP"]: "STOP"}
    perf = bit_fields(fields["PERF_CTRL"], r"bit (\d+) ([a-z]+)")
    assert perf == {macros["FN_PERF_CLEAR"]: "clear", macros["FN_PERF_FREEZE"]: "freeze"}


def test_header_compiles_and_its_address_macros_give_the_map():
    compiler = shutil.which("cc") or shutil.which("gcc")
    assert compiler, "no C compiler to compile the header with"
    spec = specification()
    checks = []
    for ctx, bank in enumerate(fn_regs.CTX_BANKS):
        for index in range(2, 8):
            for half in ("LO", "HI"):
                offset = spec[f"CTX.BASE{index}_{half}"][0]
                checks.append(f"FN_CTX_REG({ctx}u, FN_CTX_BASE_{half}({index}u)) == "
                              f"0x{bank + offset:X}u")
        status = bank + spec["CTX.CTX_STATUS"][0]
        checks.append(f"FN_CTX_REG({ctx}u, FN_CTX_STATUS) == 0x{status:X}u")
    source = '#include "fn_regs.h"\n' + "".join(
        f'_Static_assert({check}, "{check}");\n' for check in checks)
    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, "check.c")
        with open(path, "w") as handle:
            handle.write(source)
        result = subprocess.run([compiler, "-std=c11", "-Wall", "-Werror", "-I",
                                 os.path.dirname(HEADER), "-c", path, "-o",
                                 os.path.join(folder, "check.o")], capture_output=True, text=True)
    assert result.returncode == 0, result.stderr
