#!/usr/bin/env python3
"""Write the C header and the SystemVerilog map of the register description."""
import argparse
import itertools
import sys

import yaml

ACCESS_TYPES = ("RW", "RO", "W1C", "W1S")
GENERATED_NOTE = "Generated from sw/dnd_regs.yaml by scripts/gen_regs.py, do not edit."


def fail(message):
    sys.exit(f"gen_regs: {message}")


def reset_value(register):
    """Whole-register reset, or None when a field depends on the build."""
    value = 0
    for field in register["fields"]:
        if field["reset"] == "build":
            return None
        value |= field["reset"] << field["lsb"]
    return value


def copies(register):
    """Every (indices, address) of a register, scalar or array."""
    counts = register.get("count", [])
    strides = register.get("stride", [])
    for indices in itertools.product(*(range(count) for count in counts)):
        address = register["offset"] + sum(i * s for i, s in zip(indices, strides))
        yield indices, address


def check(description):
    width = description["data_bits"]
    limit = 1 << description["address_bits"]
    owner = {}
    for register in description["registers"]:
        name = register["name"]
        if register["access"] not in ACCESS_TYPES:
            fail(f"{name}: access {register['access']} unknown")
        levels = [len(register.get(key, [])) for key in ("index", "count", "stride")]
        if min(levels) != max(levels):
            fail(f"{name}: index, count and stride differ in length")
        for indices, address in copies(register):
            if address % 4 or address >= limit:
                fail(f"{name}{list(indices)}: address 0x{address:x} not a word in the map")
            if address in owner:
                fail(f"{name}{list(indices)}: address 0x{address:x} already taken by {owner[address]}")
            owner[address] = name
        used = 0
        for field in register["fields"]:
            mask = ((1 << field["width"]) - 1) << field["lsb"]
            if field["lsb"] + field["width"] > width:
                fail(f"{name}.{field['name']}: past bit {width - 1}")
            if used & mask:
                fail(f"{name}.{field['name']}: overlaps another field")
            if field["reset"] != "build" and field["reset"] >> field["width"]:
                fail(f"{name}.{field['name']}: reset value does not fit")
            used |= mask
    return len(owner)


def write_header(description, path):
    prefix = description["prefix"]
    lines = [
        "/* Dandenong-ECC registers */",
        f"/* {GENERATED_NOTE} */",
        "",
        f"#ifndef {prefix}_REGS_H",
        f"#define {prefix}_REGS_H",
        "",
    ]
    for constant in description["constants"]:
        lines.append(f"#define {prefix}_{constant['name']} {constant['value']}u")
    for register in description["registers"]:
        name = f"{prefix}_{register['name']}"
        lines.append("")
        counts = register.get("count", [])
        if counts:
            arguments = register["index"]
            terms = " + ".join(f"0x{stride:x}u * ({argument})"
                               for argument, stride in zip(arguments, register["stride"]))
            lines.append(f"#define {name}_OFFSET({', '.join(arguments)}) (0x{register['offset']:03x}u + {terms})")
        else:
            lines.append(f"#define {name}_OFFSET 0x{register['offset']:03x}u")
        value = reset_value(register)
        if value is not None:
            lines.append(f"#define {name}_RESET 0x{value:08x}u")
        for field in register["fields"]:
            mask = ((1 << field["width"]) - 1) << field["lsb"]
            lines.append(f"#define {name}_{field['name']}_SHIFT {field['lsb']}u")
            lines.append(f"#define {name}_{field['name']}_MASK 0x{mask:08x}u")
    lines += ["", f"#endif /* {prefix}_REGS_H */", ""]
    with open(path, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines))


def write_map(description, path):
    address_bits = description["address_bits"]
    data_bits = description["data_bits"]
    lines = ["// Dandenong-ECC register map", f"// {GENERATED_NOTE}", ""]
    for register in description["registers"]:
        name = register["name"]
        lines.append(f"localparam logic [{address_bits - 1}:0] {name}_OFFSET = {address_bits}'h{register['offset']:03x};")
        for level, (count, stride) in enumerate(zip(register.get("count", []), register.get("stride", []))):
            lines.append(f"localparam logic [{address_bits - 1}:0] {name}_STRIDE{level} = {address_bits}'h{stride:03x};")
            lines.append(f"localparam int unsigned {name}_COUNT{level} = {count};")
        value = reset_value(register)
        if value is not None:
            lines.append(f"localparam logic [{data_bits - 1}:0] {name}_RESET = {data_bits}'h{value:08x};")
        for field in register["fields"]:
            lines.append(f"localparam int unsigned {name}_{field['name']}_LSB = {field['lsb']};")
            lines.append(f"localparam int unsigned {name}_{field['name']}_WIDTH = {field['width']};")
    lines.append("")
    with open(path, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines))


def bits(field):
    high = field["lsb"] + field["width"] - 1
    return f"{high}:{field['lsb']}" if field["width"] > 1 else f"{high}"


def write_tables(description, path):
    """Register and field tables in reStructuredText for the interface document."""
    rows = []
    for register in description["registers"]:
        offset = f"0x{register['offset']:03X}"
        for level, (count, stride) in enumerate(zip(register.get("count", []), register.get("stride", []))):
            offset += f" + 0x{stride:X} x {register['index'][level]}"
        value = reset_value(register)
        reset = "build" if value is None else f"0x{value:X}"
        rows.append((offset, register["name"], register["access"], reset, register["description"]))
    lines = [".. list-table:: Registers", "   :header-rows: 1", "",
             "   * - Offset", "     - Name", "     - Access", "     - Reset", "     - Description"]
    for row in rows:
        lines.append(f"   * - {row[0]}")
        lines += [f"     - {cell}" for cell in row[1:]]
    lines += ["", ".. list-table:: Fields", "   :header-rows: 1", "",
              "   * - Register", "     - Field", "     - Bits", "     - Reset", "     - Description"]
    for register in description["registers"]:
        for field in register["fields"]:
            if field["width"] == description["data_bits"]:
                continue
            reset = field["reset"] if field["reset"] == "build" else f"0x{field['reset']:X}"
            lines.append(f"   * - {register['name']}")
            lines += [f"     - {field['name']}", f"     - {bits(field)}", f"     - {reset}",
                      f"     - {field['description']}"]
    lines.append("")
    with open(path, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("description", nargs="?", default="sw/dnd_regs.yaml")
    parser.add_argument("--header", default="sw/dnd_regs.h")
    parser.add_argument("--map", default="rtl/dnd_regs_map.svh")
    parser.add_argument("--tables", help="also write the register tables in reStructuredText")
    arguments = parser.parse_args()

    with open(arguments.description, encoding="ascii") as handle:
        description = yaml.safe_load(handle)
    words = check(description)
    print(f"gen_regs: {len(description['registers'])} registers, {words} mapped words")

    write_header(description, arguments.header)
    print(f"gen_regs: wrote {arguments.header}")
    write_map(description, arguments.map)
    print(f"gen_regs: wrote {arguments.map}")
    if arguments.tables:
        write_tables(description, arguments.tables)
        print(f"gen_regs: wrote {arguments.tables}")


if __name__ == "__main__":
    main()
