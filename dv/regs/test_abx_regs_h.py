"""The register header against the register tables of doc/interface.rst.

Every expected value is read from the specification, and every header value
is computed by the C compiler from the header itself.
"""

import re
import shutil
import subprocess
import tempfile
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
SPEC = ROOT / "doc" / "interface.rst"
HEADER = ROOT / "sw" / "include" / "abx_regs.h"

RINGS = range(4)

# register map entries given as a base plus a stride per ring or counter
PER_INDEX = re.compile(r"^(0x[0-9A-Fa-f]+)\s*\+\s*(0x[0-9A-Fa-f]+|\d+)\s+([ri])$")
BIT_RANGE = re.compile(r"^(\d+)(?::(\d+))?$")


def spec_lines():
    return SPEC.read_text().splitlines()


def section(lines, title):
    """Lines of the section under the given heading, up to the next heading."""
    for number, line in enumerate(lines[:-1]):
        underline = lines[number + 1]
        if line.strip() == title and underline and set(underline) <= set("=-~^") \
                and len(underline) >= len(title):
            body = []
            for index in range(number + 2, len(lines) - 1):
                following = lines[index + 1]
                if lines[index].strip() and following and set(following) <= set("=-~^") \
                        and len(following) >= len(lines[index].strip()):
                    break
                body.append(lines[index])
            return body
    raise AssertionError(f"no section {title!r} in the specification")


def list_table(body):
    """Rows of the first list-table in a section, header row included, cells joined."""
    start = next((i for i, line in enumerate(body) if line.strip() == ".. list-table::"), None)
    if start is None:
        raise AssertionError("section holds no list-table")
    rows = []
    for line in body[start + 1:]:
        text = line.strip()
        if text.startswith(":") or (not text and not rows):
            continue
        if not text and rows:
            # a blank line ends the table unless a row follows
            continue
        if not line.startswith("   "):
            break
        if text.startswith("* - "):
            rows.append([text[4:]])
        elif text.startswith("- ") and rows:
            rows[-1].append(text[2:])
        elif rows:
            rows[-1][-1] += " " + text
        else:
            raise AssertionError(f"unparsed table line: {line!r}")
    if len(rows) < 2 or len({len(row) for row in rows}) != 1:
        raise AssertionError(f"malformed list-table starting {rows[:1]}")
    return rows


def table(title):
    rows = list_table(section(spec_lines(), title))
    header = [cell.lower() for cell in rows[0]]
    return [dict(zip(header, row)) for row in rows[1:]]


def bits(text):
    match = BIT_RANGE.match(text.strip())
    if not match:
        raise AssertionError(f"unparsed bit range {text!r}")
    high = int(match.group(1))
    low = int(match.group(2)) if match.group(2) else high
    return low, ((1 << (high - low + 1)) - 1) << low


def header_values(expressions):
    """Evaluate C expressions over the header with the system C compiler."""
    compiler = shutil.which("cc")
    if compiler is None:
        raise AssertionError("no C compiler on PATH")
    names = sorted(expressions)
    body = "\n".join(f'  printf("%llu\\n", (unsigned long long)({name}));' for name in names)
    source = f'#include <stddef.h>\n#include <stdio.h>\n#include "abx_regs.h"\nint main(void) {{\n{body}\n  return 0;\n}}\n'
    with tempfile.TemporaryDirectory(prefix="abx_regs_") as folder:
        probe = Path(folder) / "probe"
        probe.with_suffix(".c").write_text(source)
        build = subprocess.run([compiler, "-std=c99", "-Wall", "-Wextra", "-Werror", "-pedantic",
                                f"-I{HEADER.parent}", "-o", str(probe), str(probe.with_suffix(".c"))],
                               capture_output=True, text=True)
        if build.returncode:
            raise AssertionError(f"header probe did not compile:\n{build.stderr[:3000]}")
        result = subprocess.run([str(probe)], capture_output=True, text=True, check=True)
    values = [int(word) for word in result.stdout.split()]
    assert len(values) == len(names), "header probe printed too few values"
    return dict(zip(names, values))


def check(expected):
    """expected maps a C expression to the value that the specification gives it."""
    got = header_values(expected)
    wrong = [f"{name} = {got[name]:#x}, specification {value:#x}"
             for name, value in sorted(expected.items()) if got[name] != value]
    assert not wrong, "; ".join(wrong)


def test_header_compiles_alone():
    check({"sizeof(abx_desc_t)": 64, "sizeof(abx_cpl_t)": 64})


def test_register_offsets():
    entries = table("Register map")
    assert len(entries) > 20, "register map looks truncated"
    expected = {}
    for entry in entries:
        name, offset = entry["name"], entry["offset"]
        per_index = PER_INDEX.match(offset)
        if re.fullmatch(r"0x[0-9A-Fa-f]+", offset):
            expected[f"ABX_REG_{name}"] = int(offset, 16)
        elif per_index and name.endswith(f"({per_index.group(3)})"):
            base = int(per_index.group(1), 16)
            stride = int(per_index.group(2), 0)
            macro = f"ABX_REG_{name[:-3]}"
            if per_index.group(3) == "r":
                count = len(RINGS)
                expected.setdefault("ABX_REG_RING_BASE", base)
                expected["ABX_REG_RING_BASE"] = min(expected["ABX_REG_RING_BASE"], base)
                expected["ABX_REG_RING_STRIDE"] = stride
            else:
                count = counter_count()
                expected.setdefault("ABX_REG_COUNTER_BASE", base)
            for index in range(count):
                expected[f"{macro}({index})"] = base + stride * index
        else:
            raise AssertionError(f"unparsed register map row {entry}")
    check(expected)


def test_every_header_register_is_specified():
    names = {row["name"].split("(")[0] for row in table("Register map")}
    macros = set(re.findall(r"^#define ABX_REG_(\w+?)(?:\(| )", HEADER.read_text(), re.M))
    # base, stride and the per-ring selector build the indexed offsets
    helpers = {"RING_BASE", "RING_STRIDE", "RING", "COUNTER_BASE"}
    extra = sorted(macros - names - helpers)
    missing = sorted(names - macros)
    assert not extra and not missing, f"header only: {extra}, specification only: {missing}"


def test_reset_values_and_version():
    entries = {row["name"]: row for row in table("Register map")}
    version = entries["VERSION"]
    match = re.search(r"version (\d+)\.(\d+)", version["function"])
    assert match, f"VERSION function {version['function']!r} names no version"
    major, minor = int(match.group(1)), int(match.group(2))
    assert (major, minor) == (1, 1), f"specification gives interface version {major}.{minor}"
    assert int(version["reset"], 16) == major << 16 | minor << 8
    check({
        "ABX_ID_VALUE": int(entries["ID"]["reset"], 16),
        "ABX_VERSION_VALUE": int(version["reset"], 16),
        "ABX_SPLIT_DEFAULT": int(entries["SPLIT"]["reset"], 16),
    })


@pytest.mark.parametrize("register", ["CTRL", "STATUS", "ERR_INFO", "CPL_ERR"])
def test_field_tables(register):
    title = "ERR_INFO, ERR_RING_INDEX, ERR_NODE, ERR_EDGE" if register == "ERR_INFO" else register
    expected = {}
    for row in table(title):
        position = row.get("bit", row.get("bits"))
        shift, mask = bits(position)
        field = row["field"].upper()
        expected[f"ABX_{register}_{field}_SHIFT"] = shift
        expected[f"ABX_{register}_{field}_MASK"] = mask
    check(expected)


def test_interrupt_bits():
    rows = table("IRQ_STATUS and IRQ_ENABLE")
    expected = {f"ABX_IRQ_{row['name'].upper()}": bits(row["bit"])[1] for row in rows}
    expected["ABX_IRQ_ALL"] = sum(expected.values())
    check(expected)


def test_fields_named_in_the_register_map():
    entries = {row["name"]: row["function"] for row in table("Register map")}

    def field_of(name, pattern):
        match = re.search(pattern, entries[name])
        assert match, f"{name}: {entries[name]!r} does not match {pattern!r}"
        return bits(match.group(1))

    base_lo = field_of("CPL_BASE_LO", r"bits (\d+:\d+) \(bits")
    assert base_lo == field_of("RING_BASE_LO(r)", r"bits (\d+:\d+) \(bits")
    base_hi = field_of("CPL_BASE_HI", r"in bits (\d+:\d+)")
    assert base_hi == field_of("RING_BASE_HI(r)", r"in bits (\d+:\d+)")
    size = field_of("CPL_SIZE", r"^bits (\d+:\d+),")
    assert size == field_of("RING_SIZE(r)", r"^bits (\d+:\d+),")
    index = field_of("CPL_PROD", r"^bits (\d+:\d+),")
    for name in ("CPL_CONS", "RING_TAIL(r)", "RING_HEAD(r)"):
        assert index == field_of(name, r"^bits (\d+:\d+),")
    enable = field_of("RING_CTRL(r)", r"bit (\d+) enable")
    priority = field_of("RING_CTRL(r)", r"bits (\d+:\d+) priority")
    error_index = field_of("ERR_RING_INDEX", r"bits (\d+:\d+)")
    check({
        "ABX_BASE_LO_MASK": base_lo[1],
        "ABX_BASE_HI_MASK": base_hi[1],
        "ABX_SIZE_LOG2_SHIFT": size[0],
        "ABX_SIZE_LOG2_MASK": size[1],
        "ABX_INDEX_SHIFT": index[0],
        "ABX_INDEX_MASK": index[1],
        "ABX_RING_CTRL_ENABLE_SHIFT": enable[0],
        "ABX_RING_CTRL_ENABLE_MASK": enable[1],
        "ABX_RING_CTRL_PRIORITY_SHIFT": priority[0],
        "ABX_RING_CTRL_PRIORITY_MASK": priority[1],
        "ABX_ERR_RING_INDEX_SHIFT": error_index[0],
        "ABX_ERR_RING_INDEX_MASK": error_index[1],
    })


def test_split_threshold_field():
    text = " ".join(section(spec_lines(), "SPLIT"))
    match = re.search(r"Bits (\d+:\d+) hold the split threshold T in edges", text)
    assert match, "SPLIT section gives no threshold bits"
    _, mask = bits(match.group(1))
    # the field is T itself, its low bits read 0, so a get of the reset value is T unshifted
    reset = int({row["name"]: row for row in table("Register map")}["SPLIT"]["reset"], 16)
    check({"ABX_SPLIT_THRESHOLD_MASK": mask,
           f"ABX_FIELD_GET({reset:#x}u, ABX_SPLIT_THRESHOLD)": reset & mask,
           "ABX_SPLIT_DEFAULT": reset & mask})


def counter_count():
    return len(table("Counter events"))


def test_counter_indices():
    rows = table("Counter events")
    assert [int(row["index"]) for row in rows] == list(range(len(rows)))
    expected = {f"ABX_CNT_{row['name']}": int(row["index"]) for row in rows}
    expected["ABX_NUM_COUNTERS"] = len(rows)
    text = " ".join(spec_lines())
    match = re.search(r"Rings are numbered r = 0 to (\d+) and counters i = 0 to (\d+)", text)
    assert match, "register map gives no ring and counter ranges"
    assert int(match.group(2)) + 1 == len(rows)
    expected["ABX_NUM_RINGS"] = int(match.group(1)) + 1
    check(expected)


def bit_mask(text):
    """Mask of a cell such as '30:19, 15:0'."""
    mask = 0
    for part in text.split(","):
        mask |= bits(part)[1]
    return mask


def test_descriptor_word0_fields():
    expected = {}
    reserved = 0
    for row in table("Descriptor"):
        if row["word"] != "0":
            continue
        if row["field"] == "reserved":
            reserved |= bit_mask(row["bits"])
            continue
        shift, mask = bits(row["bits"])
        field = row["field"].upper()
        expected[f"ABX_DESC_{field}_SHIFT"] = shift
        expected[f"ABX_DESC_{field}_MASK"] = mask
    assert "ABX_DESC_EXT_MASK" in expected, "descriptor table gives no ext bit"
    expected["ABX_DESC_W0_RESERVED_MASK"] = reserved
    check(expected)


def test_descriptor_extension():
    rows = table("Descriptor extension")
    expected = {"sizeof(abx_ext_t)": 64}
    reserved = {}
    mark_word = 0
    for row in rows:
        word, field = row["word"], row["field"]
        if field == "reserved":
            if " to " in word:
                first, last = (int(part) for part in word.split(" to "))
                assert last == 15, f"extension reserved words end at {last}"
                expected["offsetof(abx_ext_t, reserved)"] = 4 * first
            else:
                reserved[int(word)] = reserved.get(int(word), 0) | bit_mask(row["bits"])
            continue
        shift, mask = bits(row["bits"])
        if field in ("seed_lo", "seed_hi"):
            assert mask == 0xFFFFFFFF, f"{field} is not a whole word"
            expected[f"offsetof(abx_ext_t, {field})"] = 4 * int(word)
            continue
        name = f"ABX_EXT_{field.upper()}"
        expected[f"{name}_SHIFT"] = shift
        expected[f"{name}_MASK"] = mask
        value = re.fullmatch(r"must be (\d+)", row["meaning"])
        if value:
            assert word == "0", f"{field}: a fixed value outside the mark word"
            mark_word |= int(value.group(1)) << shift
            if field == "mark_op":
                expected["ABX_EXT_MARK_OP"] = int(value.group(1))
        if field == "fanout":
            limit = re.search(r"1 to (\d+)", row["meaning"])
            assert limit, f"fanout range not given in {row['meaning']!r}"
            expected["ABX_MAX_FANOUT"] = int(limit.group(1))
    text = " ".join(section(spec_lines(), "Descriptor extension"))
    stated = re.search(r"the mark (0x[0-9A-Fa-f]+)", text)
    assert stated, "the extension section does not give the mark word"
    assert int(stated.group(1), 16) == mark_word, "mark word disagrees with the field table"
    expected["ABX_EXT_MARK_WORD"] = mark_word
    expected["offsetof(abx_ext_t, mark)"] = 0
    expected["offsetof(abx_ext_t, sampling)"] = 4
    expected["ABX_EXT_W0_RESERVED_MASK"] = reserved[0]
    expected["ABX_EXT_W1_RESERVED_MASK"] = reserved[1]
    # fields and reserved bits of words 0 and 1 tile the words
    for word in (0, 1):
        fields = [row for row in rows if row["word"] == str(word) and row["field"] != "reserved"]
        used = 0
        for row in fields:
            _, mask = bits(row["bits"])
            assert not used & mask, f"word {word}: {row['field']} overlaps another field"
            used |= mask
        assert used | reserved[word] == 0xFFFFFFFF and not used & reserved[word], \
            f"word {word}: fields and reserved bits do not cover the word once"
    check(expected)


def test_check_bits():
    rows = table("Descriptor check")
    assert [int(row["bit"]) for row in rows] == list(range(len(rows)))
    expected = {f"ABX_{row['name']}": int(row["bit"]) for row in rows}
    expected["ABX_BAD_BITS"] = len(rows)
    text = " ".join(section(spec_lines(), "Descriptor check"))
    width = re.search(r"one bit of\s+a (\d+)-bit mask", text)
    assert width, "the check section gives no mask width"
    assert int(width.group(1)) == len(rows), "mask width disagrees with the check table"
    record = [row for row in table("Completion record") if row["field"] == "bad_mask"]
    assert len(record) == 1 and record[0]["word"] == "5", "no bad_mask in word 5 of the record"
    shift, mask = bits(record[0]["bits"])
    assert mask == (1 << len(rows)) - 1, "bad_mask field does not hold every check bit"
    expected["ABX_CPL_BAD_MASK_SHIFT"] = shift
    expected["ABX_CPL_BAD_MASK_MASK"] = mask
    expected["offsetof(abx_cpl_t, bad_mask)"] = 4 * int(record[0]["word"])
    check(expected)
