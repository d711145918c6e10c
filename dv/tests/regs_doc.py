"""Register map of doc/interface.rst, read from its tables."""

import re

import simrun

DOC = simrun.ROOT / "doc" / "interface.rst"
HEADING = re.compile(r"^(\S.*)\n([-~=^])\2+$", re.MULTILINE)


def sections(text):
    """Split the document into its headed sections, by title."""
    found = {}
    marks = list(HEADING.finditer(text))
    for index, mark in enumerate(marks):
        end = marks[index + 1].start() if index + 1 < len(marks) else len(text)
        found[mark.group(1).strip()] = text[mark.end():end]
    return found


def list_tables(body):
    """Every list-table of a section as rows of cells, the header row left out."""
    tables = []
    for block in re.split(r"^\.\. list-table::", body, flags=re.MULTILINE)[1:]:
        rows = []
        for line in block.splitlines()[1:]:
            if line and not line.startswith(" "):
                break
            stripped = line.strip()
            if stripped.startswith("* - "):
                rows.append([stripped[4:]])
            elif stripped.startswith("- ") and rows:
                rows[-1].append(stripped[2:])
            elif stripped and rows and not stripped.startswith(":"):
                rows[-1][-1] += " " + stripped
        tables.append(rows[1:])
    return tables


def literal(cell):
    """The first name in double back-quotes of a cell."""
    match = re.search(r"``([^`]+)``", cell)
    assert match, f"no name in {cell!r}"
    return match.group(1)


def bit_range(cell):
    """Low bit and width of a cell such as 31:16 or 7."""
    match = re.fullmatch(r"(\d+)(?::(\d+))?", cell.strip())
    assert match, f"not a bit range: {cell!r}"
    high = int(match.group(1))
    low = int(match.group(2)) if match.group(2) else high
    return low, high - low + 1


def register_map():
    """Registers, fields, events and parameter-set fields of the specification."""
    text = DOC.read_text()
    parts = sections(text)
    spec = {"registers": {}, "windows": {}, "fields": {}, "values": {}, "events": {},
            "pset": []}

    # Offsets of the register map
    for offset, name, access, meaning in list_tables(parts["Register map"])[0]:
        name = literal(name)
        window = re.fullmatch(r"(0x[0-9A-F]+) \+ (0x[0-9A-F]+) s", offset)
        if window:
            words = re.search(r"words 0 \.\. (\d+)", meaning)
            sets = re.search(r"s = 0 \.\. (\d+)", meaning)
            spec["windows"][name.split("[")[0]] = dict(
                base=int(window.group(1), 16), stride=int(window.group(2), 16),
                sets=int(sets.group(1)) + 1 if sets else None,
                words=int(words.group(1)) + 1, access=access)
        else:
            spec["registers"][name] = dict(offset=int(offset, 16), access=access)

    # Fields of the control registers, each in the section named after its register
    for title, register in [("ID (0x000)", "ID"), ("CTRL (0x004)", "CTRL"),
                            ("STATUS (0x008)", "STATUS"), ("FLUSH_RANGE (0x014)", "FLUSH_RANGE")]:
        table = list_tables(parts[title])[0]
        for row in table:
            bits, name = row[0], literal(row[1])
            low, width = bit_range(bits)
            spec["fields"][(register, name)] = (low, width)
            if register == "ID":
                spec["values"][(register, name)] = row[2]

    # Events, one bit each in IRQ_STATUS and IRQ_ENABLE
    events_section = parts["IRQ_STATUS (0x00C) and IRQ_ENABLE (0x010)"]
    for bit, name, _ in list_tables(events_section)[0]:
        spec["events"][literal(name)] = int(bit)
    unused = re.search(r"bits (\d+):(\d+) are unused", events_section)
    spec["irq_width"] = int(unused.group(2))

    # COMMIT holds one request bit per set
    commit = re.search(r"pending requests in bits (\d+):(\d+)", parts["COMMIT (0x018)"])
    spec["fields"][("COMMIT", "SET")] = bit_range(f"{commit.group(1)}:{commit.group(2)}")

    # Parameter-set words
    for row in list_tables(parts["Parameter-set words"])[0]:
        word, bits, field, reset, meaning = row
        name = literal(field)
        if name.startswith("target[") and "," in bits:
            for tap, part in enumerate(bits.split(",")):
                low, width = bit_range(part)
                spec["pset"].append((f"target[{tap}]", int(word), low, width, meaning))
        elif name == "event_bias[i]":
            high = int(re.fullmatch(r"4i\+(\d+):4i", bits).group(1))
            for index in range(8):
                spec["pset"].append((f"event_bias[{index}]", int(word), 4 * index, high + 1,
                                     meaning))
        elif name.startswith("fir_init["):
            odd = name.endswith("+1]")
            low, width = bit_range(bits)
            first = int(re.fullmatch(r"(\d+) \+ j", word).group(1))
            for pair in range(8):
                spec["pset"].append((f"fir_init[{2 * pair + odd}]", first + pair, low, width,
                                     meaning))
        else:
            low, width = bit_range(bits)
            spec["pset"].append((name, int(word), low, width, meaning))
    return spec
