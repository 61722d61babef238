#!/usr/bin/env python3
# ==========================================================================
# iss2commit.py  QEMU single-step run to commit-log trace
# ==========================================================================

import argparse
import os
import re
import socket
import struct
import subprocess
import sys
import tempfile
import time

# --------------------------------------------------------------------------
# Plant
# --------------------------------------------------------------------------

TORQUE       = 0x1000_0000
GATE         = 0x1000_0008
TEST_END     = 0x1000_0010
TIMER        = 0x1000_0018
DEVICE_BASE  = 0x1000_0000
DEVICE_END   = 0x1000_1000
RAM_BASE     = 0x8000_0000
RAM_END      = 0x8004_0000

MTIP_CAUSE   = 7
RECORD_LIMIT = 30000


def torque_sample(index):
    return (((index * 1103515245 + 12345) & 0xFFFF_FFFF) >> 16) & 0xFFFF


class Plant:
    def __init__(self):
        self.samples = 0
        self.registers = {GATE: 0, TIMER: 0}
        self.countdown = 0
        self.pending = False
        self.exit_code = None

    def read(self, address, size):
        word = address & ~7
        if word == TORQUE:
            value = torque_sample(self.samples)
            self.samples += 1
        else:
            value = self.registers.get(word, 0)
        shift = (address & 7) * 8
        return (value >> shift) & ((1 << (8 * size)) - 1)

    def write(self, address, size, value):
        word = address & ~7
        shift = (address & 7) * 8
        mask = ((1 << (8 * size)) - 1) << shift
        if word == TEST_END:
            self.exit_code = value
        elif word in self.registers:
            merged = (self.registers[word] & ~mask) | ((value << shift) & mask)
            self.registers[word] = merged
            if word == TIMER:
                self.countdown = merged
                self.pending = False

    def advance(self):
        if self.countdown:
            self.countdown -= 1
            if self.countdown == 0:
                self.pending = True

    def acknowledge(self):
        self.pending = False


# --------------------------------------------------------------------------
# Instruction decode
# --------------------------------------------------------------------------

TRAP_NAMES = {
    0: "instruction_address_misaligned", 1: "instruction_access_fault",
    2: "illegal_instruction", 3: "breakpoint",
    4: "load_address_misaligned", 5: "load_access_fault",
    6: "store_address_misaligned", 7: "store_access_fault",
    8: "user_ecall", 9: "supervisor_ecall", 11: "machine_ecall",
    12: "instruction_page_fault", 13: "load_page_fault",
    15: "store_page_fault",
}

FCSR = 0x003
TRACKED_CSRS = {
    0x003: "fcsr", 0x300: "mstatus", 0x304: "mie", 0x305: "mtvec",
    0x340: "mscratch", 0x341: "mepc", 0x342: "mcause", 0x343: "mtval",
}
FP_CSRS = (0x001, 0x002, 0x003)
FP_TO_INTEGER = (0x50, 0x51, 0x60, 0x61, 0x70, 0x71)


def sext(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class Insn:
    def __init__(self, word):
        self.word = word
        self.kind = "plain"
        self.xrd = None
        self.frd = None
        self.access = None
        self.size = 0
        self.signed = False
        self.fp_data = False
        self.rs1 = (word >> 15) & 31
        self.rs2 = (word >> 20) & 31
        self.imm = 0
        self.csr = None
        self.csr_write = False
        self.fp_op = False


def decode(word):
    insn = Insn(word)
    opcode = word & 0x7F
    rd = (word >> 7) & 31
    funct3 = (word >> 12) & 7
    funct7 = word >> 25
    i_imm = sext(word >> 20, 12)
    s_imm = sext(((word >> 25) << 5) | ((word >> 7) & 31), 12)

    if word & 3 != 3:
        insn.kind = "unknown"
    elif opcode in (0x37, 0x17, 0x13, 0x1B, 0x33, 0x3B):
        insn.xrd = rd
    elif opcode == 0x6F:
        insn.kind = "jal"
        insn.xrd = rd
        insn.imm = sext(((word >> 31) << 20) | (((word >> 12) & 0xFF) << 12)
                        | (((word >> 20) & 1) << 11)
                        | (((word >> 21) & 0x3FF) << 1), 21)
    elif opcode == 0x67:
        insn.kind = "jalr"
        insn.xrd = rd
        insn.imm = i_imm
    elif opcode == 0x63:
        insn.kind = "branch"
        insn.imm = sext(((word >> 31) << 12) | (((word >> 7) & 1) << 11)
                        | (((word >> 25) & 0x3F) << 5)
                        | (((word >> 8) & 0xF) << 1), 13)
    elif opcode in (0x03, 0x07):
        insn.access = "load"
        insn.size = 1 << (funct3 & 3)
        insn.signed = funct3 < 4
        insn.imm = i_imm
        insn.fp_data = opcode == 0x07
        if insn.fp_data:
            insn.frd = rd
        else:
            insn.xrd = rd
    elif opcode in (0x23, 0x27):
        insn.access = "store"
        insn.size = 1 << (funct3 & 3)
        insn.imm = s_imm
        insn.fp_data = opcode == 0x27
    elif opcode == 0x0F:
        insn.kind = "fence"
    elif opcode == 0x73 and funct3 == 0:
        insn.kind = {0x00000073: "ecall", 0x00100073: "ebreak",
                     0x30200073: "mret", 0x10500073: "wfi"}.get(word, "unknown")
    elif opcode == 0x73 and funct3 != 4:
        insn.kind = "csr"
        insn.xrd = rd
        insn.csr = word >> 20
        insn.csr_write = funct3 in (1, 5) or insn.rs1 != 0
    elif opcode == 0x53:
        insn.fp_op = True
        if funct7 in FP_TO_INTEGER:
            insn.xrd = rd
        else:
            insn.frd = rd
    elif opcode in (0x43, 0x47, 0x4B, 0x4F):
        insn.fp_op = True
        insn.frd = rd
    else:
        insn.kind = "unknown"

    if insn.xrd == 0:
        insn.xrd = None
    return insn


# --------------------------------------------------------------------------
# GDB remote protocol
# --------------------------------------------------------------------------

class Remote:
    def __init__(self, path, xlen):
        self.sock = socket.socket(socket.AF_UNIX)
        self.sock.connect(path)
        self.buffer = b""
        self.acks = True
        self.xlen = xlen
        self.send("qSupported:xmlRegisters=riscv")
        self.send("QStartNoAckMode")
        self.acks = False
        self.send("?")
        self.map_registers()

    def send(self, data):
        raw = data.encode()
        self.sock.sendall(b"$" + raw + b"#%02x" % (sum(raw) & 0xFF))
        if self.acks:
            while self.take(1) != b"+":
                pass
        return self.receive()

    def take(self, count):
        while len(self.buffer) < count:
            self.fill()
        data, self.buffer = self.buffer[:count], self.buffer[count:]
        return data

    def fill(self):
        chunk = self.sock.recv(65536)
        if not chunk:
            raise RuntimeError("QEMU closed the debug connection")
        self.buffer += chunk

    def receive(self):
        while True:
            start = self.buffer.find(b"$")
            end = self.buffer.find(b"#", start + 1) if start >= 0 else -1
            if start >= 0 and end >= 0 and len(self.buffer) >= end + 3:
                packet = self.buffer[start + 1:end].decode()
                self.buffer = self.buffer[end + 3:]
                if self.acks:
                    self.sock.sendall(b"+")
                return packet
            self.fill()

    def document(self, name):
        text, offset = "", 0
        while True:
            reply = self.send("qXfer:features:read:%s:%x,ffb" % (name, offset))
            if reply[:1] not in ("m", "l"):
                raise RuntimeError("cannot read %s: %s" % (name, reply))
            text += reply[1:]
            offset += len(reply) - 1
            if reply[0] == "l":
                return text

    def map_registers(self):
        self.numbers = {}
        number = 0
        target = self.document("target.xml")
        for include in re.findall(r'href="([^"]+)"', target):
            for attributes in re.findall(r"<reg ([^>]*)>", self.document(include)):
                name = re.search(r'name="([^"]+)"', attributes).group(1)
                explicit = re.search(r'regnum="(\d+)"', attributes)
                number = int(explicit.group(1)) if explicit else number
                self.numbers[name] = number
                number += 1
        self.csr_base = self.numbers["mstatus"] - 0x300

    def decode_value(self, text):
        return int.from_bytes(bytes.fromhex(text), "little")

    def read_gprs(self):
        raw = bytes.fromhex(self.send("g"))
        width = self.xlen // 8
        return [int.from_bytes(raw[i * width:(i + 1) * width], "little")
                for i in range(33)]

    def read(self, number):
        reply = self.send("p%x" % number)
        if reply.startswith("E"):
            raise RuntimeError("register %d unreadable: %s" % (number, reply))
        return self.decode_value(reply)

    def write(self, number, value, bits=None):
        bits = bits or self.xlen
        data = (value & ((1 << bits) - 1)).to_bytes(bits // 8, "little").hex()
        reply = self.send("P%x=%s" % (number, data))
        if reply != "OK":
            raise RuntimeError("register %d write refused: %s" % (number, reply))

    def read_csr(self, address):
        return self.read(self.csr_base + address)

    def write_csr(self, address, value):
        self.write(self.csr_base + address, value)

    def fpr(self, index):
        return self.read(self.numbers["ft0"] + index)

    def memory(self, address, count):
        reply = self.send("m%x,%x" % (address, count))
        if reply.startswith("E"):
            raise RuntimeError("memory at 0x%x unreadable" % address)
        return bytes.fromhex(reply)

    def step(self):
        reply = self.send("s")
        if not reply.startswith(("T05", "S05")):
            raise RuntimeError("unexpected stop reply " + reply)


# --------------------------------------------------------------------------
# Trace run
# --------------------------------------------------------------------------

class Tracer:
    def __init__(self, remote, xlen, output):
        self.remote = remote
        self.xlen = xlen
        self.mask = (1 << xlen) - 1
        self.digits = xlen // 4
        self.output = output
        self.plant = Plant()
        self.fetched = {}
        self.records = 0
        self.instructions = 0
        self.traps = 0
        self.interrupts = 0
        self.has_fp = "ft0" in remote.numbers
        self.priv_number = remote.numbers["priv"]

    def hexword(self, value):
        return "0x%0*x" % (self.digits, value & self.mask)

    def fetch(self, pc):
        if pc not in self.fetched:
            self.fetched[pc] = int.from_bytes(self.remote.memory(pc, 4), "little")
        return self.fetched[pc]

    def emit(self, text):
        self.output.write("core   0: " + text + "\n")

    def emit_trap(self, title, epc, tval, mstatus):
        self.emit("%s, epc %s" % (title, self.hexword(epc)))
        self.emit("          tval %s" % self.hexword(tval))
        self.emit("          c768_mstatus %s" % self.hexword(mstatus))
        self.records += 1
        self.plant.advance()

    def interrupt_enabled(self):
        mie = self.remote.read_csr(0x304)
        mstatus = self.remote.read_csr(0x300)
        return bool(mie & (1 << MTIP_CAUSE)) and (self.priv < 3 or bool(mstatus & 0x8))

    def take_interrupt(self, pc):
        remote = self.remote
        mstatus = remote.read_csr(0x300)
        mtvec = remote.read_csr(0x305)
        new_status = mstatus & ~(0x8 | 0x80 | 0x1800)
        new_status |= ((mstatus >> 3) & 1) << 7
        new_status |= self.priv << 11
        remote.write_csr(0x300, new_status)
        remote.write_csr(0x341, pc)
        remote.write_csr(0x342, (1 << (self.xlen - 1)) | MTIP_CAUSE)
        remote.write_csr(0x343, 0)
        remote.write(self.priv_number, 3)
        target = mtvec & ~3
        if mtvec & 3 == 1:
            target += 4 * MTIP_CAUSE
        remote.write(32, target)

        status = remote.read_csr(0x300)
        if status != new_status & self.mask or remote.read(self.priv_number) != 3:
            raise RuntimeError("interrupt entry not accepted at 0x%x" % pc)
        self.priv = 3
        self.plant.acknowledge()
        self.interrupts += 1
        self.emit_trap("interrupt #%d" % MTIP_CAUSE, pc, 0, status)

    def device_access(self, insn, address, state):
        if address & (insn.size - 1) or insn.fp_data:
            raise RuntimeError("unsupported device access at 0x%x" % address)
        if insn.access == "store":
            value = state[insn.rs2] & ((1 << (8 * insn.size)) - 1)
            self.plant.write(address, insn.size, value)
            return None
        value = self.plant.read(address, insn.size)
        if insn.signed:
            value = sext(value, 8 * insn.size)
        value &= self.mask
        if insn.xrd is not None:
            self.remote.write(insn.xrd, value)
        return value

    def expected_next(self, insn, pc, state):
        if insn.kind in ("ecall", "ebreak", "unknown"):
            return ()
        if insn.kind == "jal":
            return ((pc + insn.imm) & self.mask,)
        if insn.kind == "jalr":
            return ((state[insn.rs1] + insn.imm) & self.mask & ~1,)
        if insn.kind == "branch":
            return ((pc + 4) & self.mask, (pc + insn.imm) & self.mask)
        if insn.kind == "mret":
            return (self.remote.read_csr(0x341) & self.mask,)
        return ((pc + 4) & self.mask,)

    def run(self):
        remote = self.remote
        state = remote.read_gprs()
        self.priv = remote.read(self.priv_number)
        fcsr = remote.read_csr(FCSR) if self.has_fp else 0

        while self.plant.exit_code is None:
            if self.records >= RECORD_LIMIT:
                raise RuntimeError("no test end within %d records" % RECORD_LIMIT)
            pc = state[32]

            if self.plant.pending and self.interrupt_enabled():
                self.take_interrupt(pc)
                state = remote.read_gprs()
                continue

            word = self.fetch(pc)
            if word & 3 != 3:
                raise RuntimeError("compressed instruction at 0x%x" % pc)
            insn = decode(word)
            fields = []
            address = None
            store_value = None
            priv = self.priv

            if insn.access:
                address = (state[insn.rs1] + insn.imm) & self.mask
                if insn.access == "store":
                    if insn.fp_data:
                        store_value = remote.fpr(insn.rs2)
                    else:
                        store_value = state[insn.rs2]
                    store_value &= (1 << (8 * insn.size)) - 1

            if address is not None and DEVICE_BASE <= address < DEVICE_END:
                self.device_access(insn, address, state)
                remote.write(32, pc + 4)
                after = remote.read_gprs()
                next_pcs = ((pc + 4) & self.mask,)
            else:
                if address is not None and not RAM_BASE <= address < RAM_END:
                    raise RuntimeError("access outside RAM at 0x%x" % address)
                next_pcs = self.expected_next(insn, pc, state)
                if insn.fp_op or insn.fp_data:
                    status = remote.read_csr(0x300)
                remote.step()
                after = remote.read_gprs()

            if after[32] not in next_pcs:
                cause = remote.read_csr(0x342)
                epc = remote.read_csr(0x341)
                if epc != pc or cause >> (self.xlen - 1) or cause not in TRAP_NAMES:
                    raise RuntimeError("unexplained control flow at 0x%x" % pc)
                if after[:32] != state[:32]:
                    raise RuntimeError("trapping instruction wrote a register at 0x%x" % pc)
                self.priv = remote.read(self.priv_number)
                self.traps += 1
                self.emit_trap("exception trap_" + TRAP_NAMES[cause], pc,
                               remote.read_csr(0x343), remote.read_csr(0x300))
                state = after
                continue

            if (insn.fp_op or insn.fp_data) and remote.read_csr(0x300) != status:
                raise RuntimeError("FP instruction changed mstatus at 0x%x" % pc)
            for index in range(1, 32):
                if after[index] != state[index] and index != insn.xrd:
                    raise RuntimeError("x%d changed without a decoded write at 0x%x"
                                       % (index, pc))
            if insn.xrd is not None:
                fields.append("x%-2d %s" % (insn.xrd, self.hexword(after[insn.xrd])))
            if insn.frd is not None:
                fields.append("f%-2d 0x%016x" % (insn.frd, remote.fpr(insn.frd)))

            csr = None
            if insn.kind == "csr" and insn.csr_write:
                csr = FCSR if insn.csr in FP_CSRS else insn.csr
                if csr not in TRACKED_CSRS:
                    raise RuntimeError("write to untracked CSR 0x%x at 0x%x" % (csr, pc))
            elif insn.kind == "mret":
                csr = 0x300
                self.priv = remote.read(self.priv_number)
            elif insn.fp_op:
                if remote.read_csr(FCSR) != fcsr:
                    csr = FCSR
            if csr is not None:
                value = remote.read_csr(csr)
                if csr == FCSR:
                    fcsr = value
                fields.append("c%d_%s %s" % (csr, TRACKED_CSRS[csr], self.hexword(value)))

            if insn.access == "load":
                fields.append("mem " + self.hexword(address))
            elif insn.access == "store":
                fields.append("mem %s 0x%0*x" % (self.hexword(address), 2 * insn.size,
                                                  store_value))

            self.emit(" ".join(["%d %s (0x%08x)" % (priv, self.hexword(pc), word)] + fields))
            self.records += 1
            self.instructions += 1
            self.plant.advance()
            state = after

        return self.plant.exit_code


# --------------------------------------------------------------------------
# Trace check
# --------------------------------------------------------------------------

HEX = r"0x[0-9a-f]+"
INSTRUCTION_LINE = re.compile(
    r"core   0: [03] (?P<pc>%s) \(0x[0-9a-f]{8}\)"
    r"(?: [xf](?:\d  |\d\d )%s)?"
    r"(?: c\d+_[a-z]+ %s)?"
    r"(?: mem (?P<address>%s)(?: (?P<data>%s))?)?$" % (HEX, HEX, HEX, HEX, HEX))
TRAP_LINES = (
    re.compile(r"core   0: (?:exception trap_[a-z_]+|interrupt #\d+), epc %s$" % HEX),
    re.compile(r"core   0:           tval %s$" % HEX),
    re.compile(r"core   0:           c768_mstatus %s$" % HEX),
)


def check_trace(path, xlen):
    digits = xlen // 4
    numbered = [(number, line.rstrip("\n")) for number, line in enumerate(open(path), 1)
                if not line.startswith("#")]
    lines = [line for _, line in numbered]
    index = 0
    last = None
    while index < len(lines):
        line = lines[index]
        if TRAP_LINES[0].match(line):
            for offset in (1, 2):
                if index + offset >= len(lines) or not TRAP_LINES[offset].match(lines[index + offset]):
                    raise RuntimeError("broken trap record at line %d" % numbered[index][0])
            index += 3
            continue
        match = INSTRUCTION_LINE.match(line)
        widths = [len(token) - 2 for token in re.findall(HEX, line[line.find(")") + 1:])]
        if match and match.group("data"):
            widths.pop()
        if not match or len(match.group("pc")) != digits + 2 or any(
                width not in (digits, 16) for width in widths):
            raise RuntimeError("unparsed line %d: %s" % (numbered[index][0], line))
        last = match
        index += 1
    if (last is None or last.group("data") is None
            or int(last.group("address"), 16) != TEST_END or int(last.group("data"), 16) != 0):
        raise RuntimeError("trace does not end with a test-end write of 0")


# --------------------------------------------------------------------------
# Command line
# --------------------------------------------------------------------------

QEMU_CPUS = {
    64: ("qemu-system-riscv64",
         "rv64i,m=true,f=true,d=true,zicsr=true,s=false,u=true,c=false,pmp=false,mmu=false"),
    32: ("qemu-system-riscv32",
         "rv32i,m=true,zicsr=true,s=false,u=true,c=false,pmp=false,mmu=false"),
}


def elf_entry(path):
    with open(path, "rb") as elf:
        header = elf.read(32)
    if header[:4] != b"\x7fELF":
        raise RuntimeError(path + " is not an ELF file")
    if header[4] == 2:
        return struct.unpack_from("<Q", header, 24)[0]
    return struct.unpack_from("<I", header, 24)[0]


def qemu_version(binary):
    text = subprocess.run([binary, "--version"], capture_output=True, text=True).stdout
    return re.search(r"version (\S+)", text).group(1)


def generate(args):
    binary, cpu = QEMU_CPUS[args.xlen]
    with tempfile.TemporaryDirectory() as scratch:
        socket_path = os.path.join(scratch, "gdb.sock")
        command = [binary, "-machine", "virt", "-cpu", cpu, "-m", "128M",
                   "-bios", "none", "-kernel", args.elf, "-display", "none",
                   "-serial", "none", "-monitor", "none", "-S",
                   "-chardev", "socket,path=%s,server=on,wait=off,id=debug" % socket_path,
                   "-gdb", "chardev:debug"]
        qemu = subprocess.Popen(command, stdout=subprocess.DEVNULL, stderr=subprocess.PIPE)
        try:
            for _ in range(200):
                if os.path.exists(socket_path) or qemu.poll() is not None:
                    break
                time.sleep(0.05)
            remote = Remote(socket_path, args.xlen)
            remote.write(32, elf_entry(args.elf))

            body = tempfile.SpooledTemporaryFile(mode="w+")
            tracer = Tracer(remote, args.xlen, body)
            exit_code = tracer.run()
        finally:
            qemu.kill()
            qemu.wait()

    with open(args.output, "w") as output:
        output.write("# Generated by iss2commit.py from QEMU %s (%s, -cpu %s) running %s.\n"
                     % (qemu_version(binary), binary, cpu, os.path.basename(args.elf)))
        output.write("# Do not edit. Rebuild with gen_traces.sh.\n")
        output.write("# records %d, instructions %d, exceptions %d, interrupts %d, "
                     "torque samples %d\n" % (tracer.records, tracer.instructions,
                                              tracer.traps, tracer.interrupts,
                                              tracer.plant.samples))
        body.seek(0)
        output.write(body.read())

    print("%s: %d instructions, %d exceptions, %d interrupts, exit code %d"
          % (os.path.basename(args.output), tracer.instructions, tracer.traps,
             tracer.interrupts, exit_code))
    check_trace(args.output, args.xlen)
    return 0 if exit_code == 0 else 1


def main():
    parser = argparse.ArgumentParser(description="Run an ELF on QEMU and write a commit-log trace.")
    parser.add_argument("--xlen", type=int, choices=(32, 64), required=True)
    parser.add_argument("--check", action="store_true", help="only check an existing trace")
    parser.add_argument("--elf")
    parser.add_argument("output")
    args = parser.parse_args()
    try:
        if args.check:
            check_trace(args.output, args.xlen)
            return 0
        return generate(args)
    except RuntimeError as error:
        print("iss2commit.py: %s" % error, file=sys.stderr)
        return 1


if __name__ == "__main__":
    sys.exit(main())
