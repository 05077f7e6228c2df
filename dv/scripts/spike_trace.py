#!/usr/bin/env python3

import re
import sys

CAUSES = {
    "trap_illegal_instruction": 2,
    "trap_load_address_misaligned": 4,
    "trap_load_access_fault": 5,
    "trap_store_address_misaligned": 6,
    "trap_store_access_fault": 7,
    "trap_load_page_fault": 13,
    "trap_store_page_fault": 15,
}

COMMIT = re.compile(r"^core\s+\d+: (\d) 0x([0-9a-f]+) \(0x([0-9a-f]+)\)(.*)$")
FETCH = re.compile(r"^core\s+\d+: 0x([0-9a-f]+) \(0x([0-9a-f]+)\)")
EXCEPTION = re.compile(r"^core\s+\d+: exception (\w+), epc 0x([0-9a-f]+)")
TVAL = re.compile(r"^core\s+\d+:\s+tval 0x([0-9a-f]+)")

VLEN_HEX = 256
IMAGE_BASE = 0x80000000


def is_vector(bits, length):
    if length != 8:
        return False
    opcode = bits & 0x7F
    width = (bits >> 12) & 7
    if opcode == 0x57:
        return True
    return opcode in (0x07, 0x27) and width in (0, 5, 6, 7)


def memory_kind(bits):
    opcode = bits & 0x7F
    if opcode == 0x07:
        return 1
    if opcode == 0x27:
        return 2
    return 0


def result_kind(bits):
    opcode = bits & 0x7F
    funct3 = (bits >> 12) & 7
    funct6 = bits >> 26
    vs1 = (bits >> 15) & 0x1F
    if opcode != 0x57:
        return 0
    if funct3 == 7:
        return 3
    if funct3 == 2 and funct6 == 0x10 and vs1 in (0x00, 0x10, 0x11):
        return 1
    if funct3 == 1 and funct6 == 0x10 and vs1 == 0x00:
        return 2
    return 0


def is_fault_only_first(bits):
    return (bits & 0x7F) == 0x07 and ((bits >> 26) & 3) == 0 and ((bits >> 20) & 0x1F) == 0x10


def keep_trimmed_tail(machine, bits, writes):
    """Register writes of a fault-only-first load with the elements from its new vl up to the
    old one put back to their values before it. Spike writes the fields of the trimming
    segment below the faulting one, which the specification permits, but the unit leaves
    every element at or past the new vl undisturbed."""
    written = dict(writes)
    if "c3104_vl" not in written:
        return writes
    new_vl = int(written["c3104_vl"], 16)
    eew_bytes = {0: 1, 5: 2, 6: 4, 7: 8}[(bits >> 12) & 7]
    sew_bytes = 1 << ((machine.vtype >> 3) & 7)
    lmul_eighths = {0: 8, 1: 16, 2: 32, 3: 64, 5: 1, 6: 2, 7: 4}[machine.vtype & 7]
    field_registers = max(1, lmul_eighths * eew_bytes // sew_bytes // 8)
    fields = ((bits >> 29) & 7) + 1
    vd = (bits >> 7) & 0x1F
    register_bytes = VLEN_HEX // 2
    values = {}
    for key, value_text in writes:
        if key[0] == "v":
            values[int(key[1:])] = int(value_text, 16)
    for field in range(fields):
        for element in range(new_vl, machine.vl):
            start = element * eew_bytes
            register = vd + field * field_registers + start // register_bytes
            if register not in values:
                continue
            mask = ((1 << (8 * eew_bytes)) - 1) << (8 * (start % register_bytes))
            values[register] = (values[register] & ~mask) | (machine.v[register] & mask)
    return [(key, "%x" % values[int(key[1:])]) if key[0] == "v" else (key, value_text)
            for key, value_text in writes]


def scalar_load_bytes(bits, length):
    """Access size of a scalar integer or FP load, or 0 for any other instruction."""
    if length == 4:
        quadrant = bits & 3
        funct3 = bits >> 13
        if quadrant in (0, 2) and funct3 in (1, 2, 3):
            return {1: 8, 2: 4, 3: 8}[funct3]
        return 0
    opcode = bits & 0x7F
    funct3 = (bits >> 12) & 7
    if opcode == 0x03 and funct3 != 7:
        return {0: 1, 1: 2, 2: 4, 3: 8, 4: 1, 5: 2, 6: 4}[funct3]
    if opcode == 0x07 and funct3 in (1, 2, 3):
        return 1 << funct3
    return 0


def is_unordered_scatter(bits):
    return (bits & 0x7F) == 0x27 and ((bits >> 26) & 3) == 1


def is_sfence(bits):
    return (bits & 0xFE007FFF) == 0x12000073


def parse_writes(text):
    """Key and value pairs of a commit line, stores as (addr, value, bytes), load addresses."""
    tokens = text.split()
    writes = []
    stores = []
    loads = []
    position = 0
    while position < len(tokens):
        key = tokens[position]
        if key == "mem":
            address = int(tokens[position + 1], 16)
            value_text = tokens[position + 2] if position + 2 < len(tokens) else ""
            if value_text.startswith("0x"):
                stores.append((address, int(value_text, 16), (len(value_text) - 2) // 2))
                position += 3
            else:
                loads.append(address)
                position += 2
            continue
        if re.fullmatch(r"[xfv]\d+|c\d+_\w+", key) and position + 1 < len(tokens):
            writes.append((key, tokens[position + 1]))
            position += 2
            continue
        position += 1
    return writes, stores, loads


class Machine:
    def __init__(self):
        self.x = [0] * 32
        self.f = [0] * 32
        self.v = [0] * 32
        self.frm = 0
        self.fflags = 0
        self.vxrm = 0
        self.vxsat = 0
        self.vstart = 0
        self.status = 0
        self.satp = 0
        self.vl = 0
        self.vtype = 1 << 63

    def apply(self, key, value_text):
        value = int(value_text, 16)
        if key[0] == "x":
            index = int(key[1:])
            if index:
                self.x[index] = value
        elif key[0] == "f":
            self.f[int(key[1:])] = value
        elif key[0] == "v":
            self.v[int(key[1:])] = value
        else:
            name = key.split("_", 1)[1]
            if name == "fflags":
                self.fflags = value & 0x1F
            elif name == "frm":
                self.frm = value & 7
            elif name == "fcsr":
                self.fflags = value & 0x1F
                self.frm = (value >> 5) & 7
            elif name == "vxrm":
                self.vxrm = value & 3
            elif name == "vxsat":
                self.vxsat = value & 1
            elif name == "vcsr":
                self.vxsat = value & 1
                self.vxrm = (value >> 1) & 3
            elif name == "vstart":
                self.vstart = value
            elif name in ("mstatus", "sstatus"):
                self.status = value
            elif name == "satp":
                self.satp = value
            elif name == "vl":
                self.vl = value
            elif name == "vtype":
                self.vtype = value


def new_record(machine, sequence, pc, bits, priv):
    rs1 = (bits >> 15) & 0x1F
    rs2 = (bits >> 20) & 0x1F
    return {
        "seq": sequence, "pc": pc, "bits": bits,
        "rs1": machine.x[rs1], "rs2": machine.x[rs2], "frs1": machine.f[rs1],
        "frm": machine.frm, "vxrm": machine.vxrm, "vstart": machine.vstart,
        "priv": priv, "sum": (machine.status >> 18) & 1, "mxr": (machine.status >> 19) & 1,
        "mem": memory_kind(bits),
        "trap": 0, "cause": 0, "tval": 0, "trap_vstart": machine.vstart,
        "vl_valid": 0, "new_vl": 0,
        "result": result_kind(bits), "result_known": 0, "result_data": 0,
        "result_vl": 0, "result_vtype": 0,
        "fflags_before": machine.fflags, "vxsat_before": machine.vxsat,
        "fflags_after": machine.fflags, "vxsat_after": machine.vxsat,
        "writes": [],
    }


def finish_record(record, machine, writes):
    rd = (record["bits"] >> 7) & 0x1F
    written = dict(writes)
    for key, value_text in writes:
        if key[0] == "v":
            record["writes"].append((int(key[1:]), int(value_text, 16)))
    if record["result"] == 3:
        # Spike logs vl and vtype only when they change
        record["result_known"] = 1
        record["result_data"] = machine.vl
        record["result_vl"] = machine.vl
        record["result_vtype"] = machine.vtype
    elif record["result"] == 1 and rd != 0:
        record["result_known"] = 1
        record["result_data"] = machine.x[rd]
    elif record["result"] == 2:
        record["result_known"] = 1
        record["result_data"] = machine.f[rd]
    if is_fault_only_first(record["bits"]) and "c3104_vl" in written:
        record["vl_valid"] = 1
        record["new_vl"] = int(written["c3104_vl"], 16)
    record["trap_vstart"] = machine.vstart
    record["fflags_after"] = machine.fflags
    record["vxsat_after"] = machine.vxsat


# Trace records, one a line, numbers in hex, read by the core model with $fscanf:
#   V seq pc bits rs1 rs2 frs1 frm vxrm vstart priv sum mxr mem trap cause tval
#     trap_vstart vl_valid new_vl result result_known result_data result_vl
#     result_vtype fflags_before fflags_after vxsat_before vxsat_after writes
#   W vreg value        register written by the V record above
#   S addr bytes data   scalar store
#   L addr bytes data   scalar load and the value Spike read
#   F satp              sfence.vma or satp write
#   A addr values       final byte that an unordered scatter wrote twice, and
#                       the 256-bit set of values it may hold
#   R vreg value        final register
#   E
# mem is 1 for a vector load and 2 for a store. result is 1 for x[rd], 2 for
# f[rd] and 3 for the vsetvl family.
def format_record(record):
    fields = [
        "seq", "pc", "bits", "rs1", "rs2", "frs1", "frm", "vxrm", "vstart", "priv", "sum", "mxr",
        "mem", "trap", "cause", "tval", "trap_vstart", "vl_valid", "new_vl",
        "result", "result_known", "result_data", "result_vl", "result_vtype",
        "fflags_before", "fflags_after", "vxsat_before", "vxsat_after",
    ]
    lines = ["V " + " ".join("%x" % record[name] for name in fields) + " %x" % len(record["writes"])]
    for register, value in record["writes"]:
        lines.append("W %x %0*x" % (register, VLEN_HEX, value))
    return lines


def read64(image, address):
    return sum(image.get(address + offset, 0) << (8 * offset) for offset in range(8))


def physical(machine, image, priv, address):
    """Sv39 translation through the page tables in the image, as Spike did it."""
    if priv == 3 and (machine.status >> 17) & 1:
        priv = (machine.status >> 11) & 3
    if priv == 3 or machine.satp >> 60 != 8:
        return address
    table = (machine.satp & ((1 << 44) - 1)) << 12
    for level in (2, 1, 0):
        index = (address >> (12 + 9 * level)) & 0x1FF
        entry = read64(image, table + 8 * index)
        if not entry & 1:
            break
        ppn = (entry >> 10) & ((1 << 44) - 1)
        if entry & 0xA:
            offset_bits = 12 + 9 * level
            offset_mask = (1 << offset_bits) - 1
            return ((ppn << 12) & ~offset_mask) | (address & offset_mask)
        table = ppn << 12
    sys.exit("no translation for store address %x" % address)


def load_hex(path):
    image = {}
    address = 0
    with open(path) as handle:
        for line in handle:
            for token in line.split():
                if token.startswith("@"):
                    address = int(token[1:], 16)
                else:
                    image[address] = int(token, 16)
                    address += 1
    return image


def write_hex(path, image):
    with open(path, "w") as handle:
        next_address = None
        column = 0
        for address in sorted(image):
            if address != next_address or column == 16:
                if column:
                    handle.write("\n")
                if address != next_address:
                    handle.write("@%08x\n" % address)
                column = 0
            handle.write("%s%02x" % (" " if column else "", image[address]))
            column += 1
            next_address = address + 1
        if column:
            handle.write("\n")


def main():
    log_path, init_path, trace_path, final_path = sys.argv[1:5]
    machine = Machine()
    image = load_hex(init_path)
    output = []
    pending = None
    fetched = (None, None)
    sequence = 0
    next_priv = 3
    ambiguous = {}

    def flush_pending():
        nonlocal pending
        if pending is not None:
            output.extend(format_record(pending))
            pending = None

    with open(log_path, errors="replace") as handle:
        for line in handle:
            match = COMMIT.match(line)
            if match:
                flush_pending()
                priv = int(match.group(1))
                status_before = machine.status
                pc = int(match.group(2), 16)
                bits_text = match.group(3)
                bits = int(bits_text, 16)
                writes, stores, loads = parse_writes(match.group(4))
                vector = is_vector(bits, len(bits_text))
                if vector:
                    pending = new_record(machine, sequence, pc, bits, priv)
                    sequence += 1
                if vector and is_fault_only_first(bits):
                    writes = keep_trimmed_tail(machine, bits, writes)
                for key, value_text in writes:
                    machine.apply(key, value_text)
                # Spike logs virtual addresses, the image and the core model want physical
                written = {}
                for address, value, size in stores:
                    address = physical(machine, image, priv, address)
                    for offset in range(size):
                        byte = (value >> (8 * offset)) & 0xFF
                        image[address + offset] = byte
                        written.setdefault(address + offset, set()).add(byte)
                        ambiguous.pop(address + offset, None)
                    if not vector:
                        output.append("S %x %x %x" % (address, size, value))
                # bytes that two elements of one unordered scatter write may keep either value
                if vector and is_unordered_scatter(bits):
                    for address, values in written.items():
                        if len(values) > 1:
                            ambiguous[address] = values
                # a load outside the program image reads Spike's boot ROM
                size = 0 if vector else scalar_load_bytes(bits, len(bits_text))
                values = [value for key, value in writes if key[0] in "xf" and key != "x0"]
                if size and len(loads) == 1 and values:
                    address = physical(machine, image, priv, loads[0])
                    if address >= IMAGE_BASE:
                        value = int(values[0], 16) & ((1 << (8 * size)) - 1)
                        output.append("L %x %x %x" % (address, size, value))
                if vector:
                    finish_record(pending, machine, writes)
                elif is_sfence(bits) or any(key == "c384_satp" for key, _ in writes):
                    output.append("F %x" % machine.satp)
                if bits == 0x30200073:
                    next_priv = (status_before >> 11) & 3
                elif bits == 0x10200073:
                    next_priv = (status_before >> 8) & 1
                else:
                    next_priv = priv
                continue

            match = FETCH.match(line)
            if match:
                fetched = (int(match.group(1), 16), match.group(2))
                continue

            match = EXCEPTION.match(line)
            if match:
                epc = int(match.group(2), 16)
                cause = CAUSES.get(match.group(1))
                if pending is None or pending["pc"] != epc:
                    flush_pending()
                    pc, bits_text = fetched
                    if pc == epc and bits_text and is_vector(int(bits_text, 16), len(bits_text)):
                        pending = new_record(machine, sequence, pc, int(bits_text, 16), next_priv)
                        sequence += 1
                if pending is not None and pending["pc"] == epc and cause is not None:
                    pending["trap"] = 1
                    pending["cause"] = cause
                    pending["result"] = 0
                    pending["result_known"] = 0
                    pending["trap_vstart"] = machine.vstart
                next_priv = 3
                continue

            match = TVAL.match(line)
            if match and pending is not None and pending["trap"]:
                pending["tval"] = int(match.group(1), 16)
                flush_pending()
                continue
    flush_pending()

    for address in sorted(ambiguous):
        output.append("A %x %064x" % (address, sum(1 << value for value in ambiguous[address])))
    for register in range(32):
        output.append("R %x %0*x" % (register, VLEN_HEX, machine.v[register]))
    output.append("E")
    with open(trace_path, "w") as handle:
        handle.write("\n".join(output) + "\n")
    write_hex(final_path, image)
    print("%s: %d vector instructions" % (trace_path, sequence))

if __name__ == "__main__":
    main()
