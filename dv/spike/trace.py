#!/usr/bin/env python3
"""Runs a test program on Spike with commit logging and writes, for the SystemVerilog host
and AXI slave agents and for the model comparison:
  <out>.trace      committed vector instructions with their operands, CSR snapshot and
                   results, and the scalar stores in program order
  <out>.mem        initial memory image (the ELF's load segments)
  <out>.final.mem  final memory image (initial image, then every store in program order)
The formats are specified in doc/units/programs.rst. Exit status: 0 if the program passed
its self-check, 1 otherwise."""

import argparse
import os
import re
import shutil
import struct
import subprocess
import sys

MEM_BASE = 0x80000000
MEM_SIZE = 0x100000
CSR_NAMES = {"vstart": 0x008, "vxsat": 0x009, "vxrm": 0x00A, "vl": 0xC20, "vtype": 0xC21,
             "fflags": 0x001, "frm": 0x002}
LINE_RE = re.compile(r"^core\s+\d+: (\d) 0x([0-9a-f]+) \(0x([0-9a-f]+)\)(.*)$")
SKIP_TOKEN_RE = re.compile(r"^(e\d+|mf?\d+|l\d+)$")


def spike_path():
    """The Spike executable of the PyPI package 'spike' (bypasses its Python launcher)."""
    try:
        import riscv  # noqa: F401 (package of the PyPI distribution 'spike')
        exe = os.path.join(os.path.dirname(riscv.__file__), "data", "bin", "spike")
        if os.access(exe, os.X_OK):
            return exe
    except ImportError:
        pass
    exe = shutil.which("spike")
    if exe is None:
        sys.exit("trace.py: Spike not found (pip install spike)")
    return exe


def elf_image(path):
    """Load segments of an ELF64 little-endian file: ({address: byte}, {symbol: address})."""
    with open(path, "rb") as f:
        data = f.read()
    if data[:4] != b"\x7fELF" or data[4] != 2 or data[5] != 1:
        sys.exit(f"trace.py: {path} is not an ELF64 little-endian file")
    phoff, shoff = struct.unpack_from("<QQ", data, 0x20)
    phentsize, phnum, shentsize, shnum = struct.unpack_from("<HHHH", data, 0x36)
    image = {}
    for i in range(phnum):
        ptype, _, off, _, paddr, filesz, _, _ = struct.unpack_from(
            "<IIQQQQQQ", data, phoff + i * phentsize)
        if ptype != 1:  # PT_LOAD
            continue
        # Zero fill past filesz is left out: memory not in the image reads as zero
        for j, b in enumerate(data[off:off + filesz]):
            image[paddr + j] = b
    symbols = {}
    sections = [struct.unpack_from("<IIQQQQIIQQ", data, shoff + i * shentsize)
                for i in range(shnum)]
    for sh in sections:
        if sh[1] != 2:  # SHT_SYMTAB
            continue
        strtab = sections[sh[6]]
        for k in range(sh[5] // 24):
            name, _, _, _, value, _ = struct.unpack_from("<IBBHQQ", data, sh[4] + k * 24)
            end = data.index(b"\0", strtab[4] + name)
            symbols[data[strtab[4] + name:end].decode()] = value
    return image, symbols


def write_image(path, image):
    """One line per 8-byte aligned word: '<address> <data>' in hex, data little-endian."""
    words = sorted({a & ~7 for a in image})
    with open(path, "w") as f:
        for w in words:
            value = 0
            for j in range(8):
                value |= image.get(w + j, 0) << (8 * j)
            f.write(f"{w:016x} {value:016x}\n")


def is_vector(insn):
    """True for an RVV instruction other than vset*: OP-V, or LOAD-FP/STORE-FP with a vector
    width field."""
    if insn & 3 != 3:
        return False
    opcode = insn & 0x7F
    funct3 = (insn >> 12) & 7
    if opcode == 0x57:
        return funct3 != 7
    if opcode in (0x07, 0x27):
        return funct3 in (0, 5, 6, 7)
    return False


def parse_writes(rest):
    """Splits the tail of a commit line into (kind, name, value[, size]) tuples."""
    toks = rest.split()
    out = []
    i = 0
    while i < len(toks):
        t = toks[i]
        if SKIP_TOKEN_RE.match(t):
            i += 1
        elif t == "mem":
            addr = int(toks[i + 1], 16)
            if i + 2 < len(toks) and toks[i + 2].startswith("0x"):
                hexdata = toks[i + 2][2:]
                out.append(("mem", addr, int(hexdata, 16), len(hexdata) // 2))
                i += 3
            else:
                i += 2  # load address
        elif t[0] in "xfv" and t[1:].isdigit():
            out.append((t[0], int(t[1:]), int(toks[i + 1], 16)))
            i += 2
        elif t.startswith("c") and "_" in t:
            out.append(("csr", t.split("_", 1)[1], int(toks[i + 1], 16)))
            i += 2
        else:
            raise ValueError(f"unexpected token '{t}' in commit log")
    return out


def convert(log_path, trace_path, image, tohost, vlen):
    xreg = [0] * 32
    freg = [0] * 32
    csr = {"vtype": 1 << 63, "vl": 0, "vstart": 0, "frm": 0, "vxrm": 0}
    exit_code = None
    nvec = 0
    with open(log_path) as log, open(trace_path, "w") as tr:
        tr.write(f"H {vlen:x} 40 {MEM_BASE:x} {MEM_SIZE:x} {tohost:x}\n")
        n = -1  # instructions committed since reset, minus one
        for line in log:
            m = LINE_RE.match(line)
            if m is None:
                continue
            n += 1
            pc = int(m.group(2), 16)
            insn = int(m.group(3), 16)
            writes = parse_writes(m.group(4))
            vec = is_vector(insn)
            if vec:
                rs1 = (insn >> 15) & 31
                rs2 = (insn >> 20) & 31
                opfvf = (insn & 0x7F) == 0x57 and (insn >> 12) & 7 == 5
                opa = freg[rs1] if opfvf else xreg[rs1]
                tr.write(f"I {n:x} {pc:x} {insn:08x} {opa:x} {xreg[rs2]:x} {csr['vtype']:x} "
                         f"{csr['vl']:x} {csr['vstart']:x} {csr['frm']:x} {csr['vxrm']:x}\n")
                nvec += 1
            for w in writes:
                kind = w[0]
                if kind == "x":
                    if w[1] != 0:
                        xreg[w[1]] = w[2]
                    if vec:
                        tr.write(f"X {w[1]:x} {w[2]:x}\n")
                elif kind == "f":
                    freg[w[1]] = w[2]
                    if vec:
                        tr.write(f"F {w[1]:x} {w[2]:x}\n")
                elif kind == "v":
                    tr.write(f"W {w[1]:x} {w[2]:0{vlen // 4}x}\n")
                elif kind == "csr":
                    name = w[1]
                    csr[name] = w[2]
                    if vec and name in CSR_NAMES and not (name == "vstart" and w[2] == 0):
                        tr.write(f"C {CSR_NAMES[name]:x} {w[2]:x}\n")
                elif kind == "mem":
                    _, addr, data, size = w
                    if addr == tohost:
                        exit_code = data >> 1
                        break
                    for j in range(size):
                        image[addr + j] = (data >> (8 * j)) & 0xFF
                    tr.write(f"{'M' if vec else 'S'} {addr:x} {size:x} {data:0{2 * size}x}\n")
            if exit_code is not None:
                tr.write(f"E {exit_code:x} {n:x}\n")
                break
    return exit_code, nvec


def main():
    ap = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    ap.add_argument("elf")
    ap.add_argument("out", help="output path without extension")
    ap.add_argument("--vlen", type=int, default=512)
    ap.add_argument("--max-insns", type=int, default=20000000)
    ap.add_argument("--keep-log", action="store_true", help="keep Spike's commit log")
    args = ap.parse_args()

    image, symbols = elf_image(args.elf)
    if "tohost" not in symbols:
        sys.exit("trace.py: the program has no tohost symbol")
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    write_image(args.out + ".mem", image)

    log_path = args.out + ".log"
    cmd = [spike_path(), f"-m{MEM_BASE:#x}:{MEM_SIZE:#x}", f"--isa=rv64gcv_zvl{args.vlen}b",
           "--log-commits", f"--instructions={args.max_insns}", args.elf]
    with open(log_path, "w") as log:
        rc = subprocess.run(cmd, stderr=log, stdout=subprocess.DEVNULL, check=False).returncode
    exit_code, nvec = convert(log_path, args.out + ".trace", image, symbols["tohost"],
                              args.vlen)
    write_image(args.out + ".final.mem", image)
    if not args.keep_log:
        os.remove(log_path)
    name = os.path.basename(args.out)
    if exit_code is None:
        print(f"{name}: FAILED: no exit through tohost (Spike status {rc})")
        return 1
    if exit_code != 0:
        print(f"{name}: FAILED: self-check code {exit_code:#x}")
        return 1
    print(f"{name}: passed, {nvec} vector instructions")
    return 0


if __name__ == "__main__":
    sys.exit(main())
