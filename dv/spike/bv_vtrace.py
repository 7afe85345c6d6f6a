# Spike commit log to .vtrace replay file
import re
import struct
import subprocess

import bv_fred_tree

VLENB = bv_fred_tree.VLEN // 8
LINE = re.compile(r"core\s+\d+: \d+ 0x([0-9a-f]+) \(0x([0-9a-f]+)\)(.*)")
VCSRS = {0x008, 0x009, 0x00A, 0x00F, 0xC20, 0xC21, 0xC22}
CSR_NAMES = {1: "fflags", 2: "frm", 8: "vstart", 9: "vxsat", 10: "vxrm", 3104: "vl", 3105: "vtype"}
M_CHUNK = 32


def elf_sections(path):
    """Allocated data sections as (addr, bytes); NOBITS sections read as zeros."""
    data = open(path, "rb").read()
    shoff, = struct.unpack_from("<Q", data, 0x28)
    shentsize, shnum, shstrndx = struct.unpack_from("<HHH", data, 0x3A)
    headers = [struct.unpack_from("<IIQQQQ", data, shoff + i * shentsize) for i in range(shnum)]
    strtab = headers[shstrndx][4]
    sections = []
    for name, kind, flags, addr, offset, size in headers:
        label = data[strtab + name:data.index(b"\0", strtab + name)].decode()
        # allocated, not executable, not the host interface
        if not flags & 2 or flags & 4 or size == 0 or label == ".tohost" or label == ".stack":
            continue
        body = bytes(size) if kind == 8 else data[offset:offset + size]
        sections.append((addr, body))
    return sections


def elf_symbol(path, name):
    out = subprocess.run(["riscv64-unknown-elf-nm", path], capture_output=True, text=True, check=True).stdout
    for line in out.splitlines():
        fields = line.split()
        if fields[-1] == name:
            return int(fields[0], 16)
    raise KeyError(name)


def is_vector(insn):
    opcode = insn & 0x7F
    funct3 = (insn >> 12) & 7
    if opcode == 0x57:
        return True
    if opcode in (0x07, 0x27):
        return funct3 in (0, 5, 6, 7)
    if opcode == 0x73 and funct3 not in (0, 4):
        return (insn >> 20) in VCSRS
    return False


def scalar_operands(insn, xregs, fregs):
    opcode = insn & 0x7F
    funct3 = (insn >> 12) & 7
    rs1 = (insn >> 15) & 31
    rs2 = (insn >> 20) & 31
    if opcode == 0x57:
        if funct3 in (4, 6):
            return xregs[rs1], 0
        if funct3 == 5:
            return fregs[rs1], 0
        if funct3 == 7:
            if insn >> 30 == 3:
                return 0, 0
            return xregs[rs1], (xregs[rs2] if insn >> 31 else 0)
        return 0, 0
    if opcode in (0x07, 0x27):
        return xregs[rs1], (xregs[rs2] if (insn >> 26) & 3 == 2 else 0)
    return (xregs[rs1] if funct3 < 4 else 0), 0


def tokens(rest):
    """Yield (name, value) for register writes and ('mem', (addr, data or None))."""
    words = rest.split()
    i = 0
    while i < len(words):
        word = words[i]
        if word == "mem":
            addr = int(words[i + 1], 16)
            data = None
            if i + 2 < len(words) and words[i + 2].startswith("0x"):
                data = words[i + 2]
                i += 1
            yield "mem", (addr, data)
            i += 2
        elif re.fullmatch(r"[xfv]\d+|c\d+_\w+", word):
            yield word, words[i + 1]
            i += 2
        else:
            i += 1


def fred_kind(insn):
    """'u' for vfredusum, 'w' for vfwredusum, None otherwise."""
    if insn & 0x707F != 0x1057:
        return None
    return {0x01: "u", 0x31: "w"}.get(insn >> 26)


def written_bits(insn, reg, byte, vl, vtype, vstart, rs1, v0):
    """Bits of one byte of register reg that the instruction wrote, from its encoding."""
    opcode = insn & 0x7F
    funct3 = (insn >> 12) & 7
    funct6 = insn >> 26
    vm = (insn >> 25) & 1
    vd = (insn >> 7) & 31
    vs1 = (insn >> 15) & 31
    sew = 8 << ((vtype >> 3) & 7)
    lmul = 2.0 ** (((vtype & 7) ^ 4) - 4)
    eew = sew
    offset = 0
    whole = mask_dst = first_only = False
    if opcode == 0x07:
        mop = (insn >> 26) & 3
        lumop = (insn >> 20) & 31
        eew = sew if mop & 1 else {0: 8, 5: 16, 6: 32, 7: 64}[funct3]
        whole = mop == 0 and lumop == 0x08
        if mop == 0 and lumop == 0x0B:
            return 0xFF if byte < (vl + 7) // 8 else 0
    elif funct3 in (0, 3, 4):
        mask_dst = funct6 in (0x11, 0x13) or funct6 >= 0x18 and funct6 <= 0x1F
        whole = funct3 == 3 and funct6 == 0x27
        first_only = funct3 == 0 and funct6 in (0x30, 0x31)
        eew = 2 * sew if first_only else sew
        if funct6 == 0x0E:
            offset = vs1 if funct3 == 3 else rs1
        if funct6 in (0x10, 0x11, 0x12, 0x13, 0x17):
            vm = 1
    elif funct3 in (2, 6):
        mask_dst = funct3 == 2 and (0x18 <= funct6 <= 0x1F or funct6 == 0x14 and vs1 in (1, 2, 3))
        first_only = funct3 == 2 and funct6 <= 0x07 or funct3 == 6 and funct6 == 0x10
        eew = 2 * sew if funct6 >= 0x30 else sew
    elif funct3 in (1, 5):
        mask_dst = funct6 in (0x18, 0x19, 0x1B, 0x1C, 0x1D, 0x1F)
        first_only = funct3 == 1 and funct6 in (0x01, 0x03, 0x05, 0x07, 0x31, 0x33) or funct3 == 5 and funct6 == 0x10
        eew = 2 * sew if funct6 >= 0x30 or funct3 == 1 and funct6 == 0x12 and 8 <= vs1 < 16 else sew
        if funct6 == 0x17:
            vm = 1

    def active(i):
        return max(vstart, offset) <= i < vl and (vm or (v0[i // 8] >> (i % 8)) & 1)

    if whole:
        return 0xFF
    if mask_dst:
        return sum(1 << b for b in range(8) if reg == vd and active(8 * byte + b))
    step = eew // 8
    if first_only:
        return 0xFF if reg == vd and byte < step and vl and not vstart else 0
    group = max(1, int(lmul * eew / sew))
    element = ((reg - vd) % 32 % group) * (VLENB // step) + byte // step
    return 0xFF if active(element) else 0


def copy_source(insn, reg):
    """Source register of reg for vmv<nr>r.v and vmv.v.v, else None."""
    vd = (insn >> 7) & 31
    if insn & 0xFE00707F == 0x9E003057:
        return (((insn >> 20) & 31) + reg - vd) % 32
    if insn & 0xFFF0707F == 0x5E000057:
        return (((insn >> 15) & 31) + reg - vd) % 32
    return None


def vector_sources(insn):
    """Vector registers named as sources by the encoding (first register of each group)."""
    opcode = insn & 0x7F
    funct3 = (insn >> 12) & 7
    vs1 = (insn >> 15) & 31
    vs2 = (insn >> 20) & 31
    vd = (insn >> 7) & 31
    if opcode == 0x73 or opcode == 0x57 and funct3 == 7:
        return set()
    sources = set() if (insn >> 25) & 1 else {0}
    if opcode == 0x27:
        sources.add(vd)
    if opcode in (0x07, 0x27) and (insn >> 26) & 1:
        sources.add(vs2)
    if opcode == 0x57 and funct3 != 7:
        sources.add(vs2)
        if funct3 in (0, 1, 2):
            sources.add(vs1)
        funct6 = insn >> 26
        if funct6 >= 0x3C or funct3 in (2, 6) and funct6 in (0x29, 0x2B, 0x2D, 0x2F) or \
                funct3 in (1, 5) and 0x28 <= funct6 <= 0x2F:
            sources.add(vd)
    return sources


def vgroup(vregs, base, count):
    return b"".join(vregs[(base + i) % 32] for i in range(count))


RECORD = re.compile(
    r"#.*|M [0-9a-f]+ (?:[0-9a-f]{2})+|S [0-9a-f]+ [1248] [0-9a-f]+|I [0-9a-f]{8} [0-9a-f]{16} [0-9a-f]{16} [0-7]|T"
    r"|R (?:x|f|vl) [0-9a-f]{16}|V (?:[12]?[0-9]|3[01]) [0-9a-f]{%d}|C (?:vstart|vxsat|vxrm|vl|vtype|fflags) [0-9a-f]+"
    % (2 * VLENB))


def check(path):
    """Line numbers of records that break the replay format; results must follow an I record."""
    bad = []
    seen_insn = False
    for number, line in enumerate(open(path), 1):
        line = line.rstrip("\n")
        if not RECORD.fullmatch(line) or line[:1] in "RVCT" and not seen_insn:
            bad.append(number)
        seen_insn |= line.startswith("I")
    return bad


def convert(elf, log_path, out):
    tohost = elf_symbol(elf, "tohost")
    xregs = [0] * 32
    fregs = [0] * 32
    vregs = [bytes(VLENB)] * 32
    spike_vregs = list(vregs)
    csr = {"frm": 0, "fflags": 0, "vl": 0, "vtype": 1 << 63, "vxrm": 0, "vstart": 0}
    ref_fflags = 0
    spike_prev = 0
    counts = {"I": 0, "S": 0, "T": 0, "tainted": 0}

    for addr, body in elf_sections(elf):
        for i in range(0, len(body), M_CHUNK):
            out.write(f"M {addr + i:x} {body[i:i + M_CHUNK].hex()}\n")

    for line in open(log_path, errors="replace"):
        match = LINE.match(line)
        if not match:
            continue
        insn = int(match.group(2), 16)
        writes = list(tokens(match.group(3)))
        vector = is_vector(insn)
        if any(n == "mem" and v[0] == tohost and v[1] for n, v in writes):
            break

        records = []
        vstart = csr["vstart"]
        rs1 = 0
        if vector:
            rs1, rs2 = scalar_operands(insn, xregs, fregs)
            reads = vector_sources(insn) if copy_source(insn, 0) is None and insn & 0x7F != 0x27 else set()
            for reg in sorted(reads):
                if vregs[reg][:8] != spike_vregs[reg][:8]:
                    records.append(f"# tree-order value in v{reg} is read here, later values follow Spike")
                    counts["tainted"] += 1
            records.append(f"I {insn:08x} {rs1:016x} {rs2:016x} {csr['frm']}")
            counts["I"] += 1
        fred = fred_kind(insn) if vector else None
        old_vregs = list(vregs)
        old_spike = list(spike_vregs)
        csr_insn = (insn & 0x7F) == 0x73
        vset = (insn & 0x707F) == 0x7057
        spike_flags = None

        for name, value in writes:
            if name == "mem":
                addr, data = value
                if data is not None and not vector:
                    size = (len(data) - 2) // 2
                    records.append(f"S {addr:x} {size} {int(data, 16):0{2 * size}x}")
                    counts["S"] += 1
                continue
            number = int(re.match(r"\w(\d+)", name).group(1))
            val = int(value, 16)
            if name[0] == "x":
                xregs[number] = val
                if vector and not vset and number:
                    records.append(f"R x {val:016x}")
            elif name[0] == "f":
                fregs[number] = val
                if vector:
                    records.append(f"R f {val:016x}")
            elif name[0] == "v":
                new = bytearray(val.to_bytes(VLENB, "little"))

                # tree-order bytes survive where this instruction did not write, and move with
                # register copies
                ref = bytes(new)
                source = copy_source(insn, number)
                for byte in range(8):
                    written = written_bits(insn, number, byte, csr["vl"], csr["vtype"], vstart, rs1, old_vregs[0])
                    if vregs[number][byte] != spike_vregs[number][byte]:
                        new[byte] = new[byte] & written | vregs[number][byte] & ~written & 0xFF
                    if source is not None and old_vregs[source][byte] != old_spike[source][byte]:
                        new[byte] = old_vregs[source][byte] & written | new[byte] & ~written & 0xFF
                ref, new = bytes(new), bytes(ref)
                spike_vregs[number] = new
                vregs[number] = ref
                if vector:
                    records.append(f"V {number} {int.from_bytes(ref, 'little'):0{2 * VLENB}x}")
            else:
                label = CSR_NAMES.get(number)
                if label is None:
                    continue
                csr[label] = val
                if label == "fflags":
                    spike_flags = val
                elif vector and not (vset and label in ("vl", "vtype")):
                    if label != "vstart" or csr_insn:
                        records.append(f"C {label} {val:x}")

        if vset:
            first = next(i for i, r in enumerate(records) if r.startswith("I"))
            records.insert(first + 1, f"R vl {csr['vl']:016x}")
            records += [f"C vl {csr['vl']:x}", f"C vtype {csr['vtype']:x}"]

        # fflags: our own accrued copy, with tree-order flags in place of Spike's
        if spike_flags is not None and fred is None:
            if csr_insn and not vector:
                ref_fflags = spike_flags
            else:
                ref_fflags |= spike_flags & ~spike_prev
            spike_prev = spike_flags
            if vector:
                records.append(f"C fflags {ref_fflags:x}")

        if fred and csr["vl"]:
            sew = 8 << ((csr["vtype"] >> 3) & 7)
            lmul = csr["vtype"] & 7
            regs = 1 << lmul if lmul < 4 else 1
            vm = (insn >> 25) & 1
            vs1 = (insn >> 15) & 31
            vs2 = (insn >> 20) & 31
            vd = (insn >> 7) & 31
            operands = (vgroup(old_vregs, vs2, regs), old_vregs[vs1], old_vregs[0], vm, sew, csr["vl"],
                        csr["frm"], fred == "w")
            bits, flags, width = bv_fred_tree.reduce(*operands)

            # the same operands summed in element order must give Spike's value
            ordered = bv_fred_tree.reduce(*operands, order="element")[0]
            if ordered.to_bytes(width // 8, "little") != spike_vregs[vd][:width // 8]:
                raise RuntimeError(f"element-order sum of {insn:08x} differs from the Spike log")
            value = bytearray(old_vregs[vd])
            value[:width // 8] = bits.to_bytes(width // 8, "little")
            vregs[vd] = bytes(value)
            records = [r for r in records if not r.startswith(("V", "C fflags"))]
            records.append("T")
            records.append(f"V {vd} {int.from_bytes(vregs[vd], 'little'):0{2 * VLENB}x}")
            if spike_flags is not None:
                spike_prev = spike_flags
            if flags:
                ref_fflags |= flags
                records.append(f"C fflags {ref_fflags:x}")
            counts["T"] += 1

        for record in records:
            out.write(record + "\n")

    if spike_prev & ~ref_fflags:
        out.write(f"# fflags {spike_prev & ~ref_fflags:x} raised only by element-order sums\n")
    return counts
