#!/usr/bin/env python3
# Generates one random RV64GC test program from a seed for make fuzz. Its output
# is written into the build folder and is not committed.
import argparse
import random
import sys

DATA = ["s0", "s1", "a0", "a1", "a2", "a3", "a4", "a5", "t3", "t4"]
NARROW = ["s0", "s1", "a0", "a1", "a2", "a3", "a4", "a5"]
NUMBER = {"s0": 8, "s1": 9, "a0": 10, "a1": 11, "a2": 12, "a3": 13, "a4": 14, "a5": 15, "t3": 28, "t4": 29}
LOOP = ["s2", "s3", "s4", "s5"]
STATE = "s10"
BUFFER = "s11"
DEPTH = "a6"
FLOATS = ["fa0", "fa1", "fa2", "fa3"]

# Kernel alias base by paging levels. The S-mode phase adds it to sp and s11,
# which hold physical addresses that are not mapped there.
ALIAS = {3: "ALIAS39", 4: "ALIAS48"}

REGISTER_OPS = ["add", "sub", "xor", "or", "and", "sll", "srl", "sra", "addw", "subw", "sllw", "srlw",
                "mul", "mulw", "mulhu", "divu", "remw", "sh1add", "sh2add", "sh3add", "add.uw",
                "sh1add.uw", "andn", "orn", "xnor", "min", "maxu", "rol", "ror", "rolw", "bset",
                "bclr", "binv", "bext", "slt", "sltu"]
IMMEDIATE_OPS = [("addi", -2048, 2047), ("xori", -2048, 2047), ("ori", -2048, 2047), ("andi", -2048, 2047),
                 ("slli", 0, 63), ("srli", 0, 63), ("srai", 0, 63), ("addiw", -2048, 2047),
                 ("slliw", 0, 31), ("rori", 0, 63), ("bseti", 0, 63), ("bclri", 0, 63),
                 ("binvi", 0, 63), ("bexti", 0, 63), ("slli.uw", 0, 63), ("sltiu", -2048, 2047)]
UNARY_OPS = ["clz", "ctz", "cpop", "clzw", "sext.b", "sext.h", "zext.h", "rev8", "orc.b"]
BRANCHES = ["beq", "bne", "blt", "bge", "bltu", "bgeu"]
AMOS = ["amoadd.d", "amoswap.w", "amoor.d", "amoxor.w", "amomax.d", "amominu.w", "amoand.d"]


def encode_addi(rd, rs1, imm):
    return ((imm & 0xFFF) << 20) | (rs1 << 15) | (rd << 7) | 0x13


def encode_c_li(rd, imm):
    return (0b010 << 13) | (((imm >> 5) & 1) << 12) | (rd << 7) | ((imm & 0x1F) << 2) | 0b01


class Function:
    def __init__(self, name, index, leaf_link=None):
        self.name = name
        self.index = index
        self.lines = []
        self.tables = []
        self.cost = 0
        self.leaf_link = leaf_link
        self.recursive = False
        self.routines = []


class Generator:
    data_registers = DATA
    narrow_registers = NARROW

    def __init__(self, seed, size):
        self.random = random.Random(seed)
        self.seed = seed
        self.size = size
        self.label_count = 0
        self.functions = []
        self.rvc = True
        self.levels = self.random.choice([3, 4])
        self.vm = self.random.random() < 0.4

    # HELPERS
    def label(self, stem):
        self.label_count += 1
        return f"{stem}_{self.label_count}"

    def emit(self, function, text):
        function.lines.append("  " + text)

    def place_label(self, function, name):
        function.lines.append(f"{name}:")

    def set_rvc(self, function, on):
        if on != self.rvc:
            self.emit(function, ".option rvc" if on else ".option norvc")
            self.rvc = on

    def narrow(self, op):
        return f".option push; .option rvc; {op}; .option pop"

    def wide(self, op):
        return f".option push; .option norvc; {op}; .option pop"

    def data(self):
        return self.random.choice(self.data_registers)

    def small(self):
        return self.random.randint(-32, 31)

    # STRAIGHT-LINE INSTRUCTIONS
    def alu(self):
        pick = self.random.random()
        rd, rs1, rs2 = self.data(), self.data(), self.data()
        if pick < 0.35:
            return f"{self.random.choice(REGISTER_OPS)} {rd}, {rs1}, {rs2}"
        if pick < 0.7:
            op, low, high = self.random.choice(IMMEDIATE_OPS)
            return f"{op} {rd}, {rs1}, {self.random.randint(low, high)}"
        if pick < 0.8:
            return f"{self.random.choice(UNARY_OPS)} {rd}, {rs1}"
        if pick < 0.9:
            return f"li {rd}, {self.small()}"
        return f"mv {rd}, {rs1}"

    def compressed(self, frame):
        rd, rs = self.random.choice(self.narrow_registers), self.random.choice(self.narrow_registers)
        choices = [
            f"c.addi {self.data()}, {self.random.choice([-7, -1, 1, 3, 9, 31])}",
            f"c.li {self.data()}, {self.small()}",
            f"c.mv {self.data()}, {self.data()}",
            f"c.add {self.data()}, {self.data()}",
            f"c.slli {self.data()}, {self.random.randint(1, 63)}",
            f"c.srli {rd}, {self.random.randint(1, 63)}",
            f"c.srai {rd}, {self.random.randint(1, 63)}",
            f"c.andi {rd}, {self.small()}",
            f"c.{self.random.choice(['and', 'or', 'xor', 'sub', 'addw', 'subw'])} {rd}, {rs}",
            f"c.addiw {self.data()}, {self.small()}",
            f"c.lui {self.data()}, {self.random.randint(1, 31)}",
            "c.nop",
        ]
        if frame:
            offset = self.random.choice([48, 56])
            choices.append(f"c.ldsp {self.data()}, {offset}(sp)")
            choices.append(f"c.sdsp {self.data()}, {offset}(sp)")
        return self.random.choice(choices)

    def memory(self, frame):
        offset = self.random.randrange(0, 256, 8)
        pick = self.random.random()
        if pick < 0.25:
            return [f"ld {self.data()}, {offset}({BUFFER})"]
        if pick < 0.45:
            return [f"sd {self.data()}, {offset}({BUFFER})"]
        if pick < 0.55:
            return [f"lw {self.data()}, {offset + 4}({BUFFER})", f"sb {self.data()}, {offset + 3}({BUFFER})"]
        if pick < 0.7 and frame:
            slot = self.random.choice([48, 56])
            return [f"sd {self.data()}, {slot}(sp)", f"ld {self.data()}, {slot}(sp)"]
        if pick < 0.85:
            return [f"addi t5, {BUFFER}, {offset}", f"{self.random.choice(AMOS)} {self.data()}, {self.data()}, (t5)"]
        first, second = self.random.sample(FLOATS, 2)
        return [f"fmv.d.x {first}, {self.data()}",
                f"{self.random.choice(['fadd.d', 'fmul.d', 'fsub.d', 'fmin.d'])} {second}, {first}, {second}",
                f"fsd {second}, {offset}({BUFFER})",
                f"fld {first}, {offset}({BUFFER})",
                f"fmv.x.d {self.data()}, {first}"]

    def fused(self):
        rd = self.data()
        upper = self.random.randint(1, 0xFFFFF)
        pick = self.random.random()
        if pick < 0.6:
            return [f"lui {rd}, {upper}", f"addi {rd}, {rd}, {self.random.randint(-2048, 2047)}"]
        if pick < 0.8:
            return [f"lui {rd}, {upper}", f"addi {self.data()}, {self.data()}, {self.random.randint(-2048, 2047)}"]
        return [f"lui {rd}, {upper}", f"addiw {rd}, {rd}, {self.random.randint(-2048, 2047)}"]

    def straight(self, function, count, frame=True):
        cost = 0
        for _ in range(count):
            pick = self.random.random()
            if pick < 0.5:
                ops = [self.alu()]
            elif pick < 0.7:
                ops = [self.narrow(self.compressed(frame))]
            elif pick < 0.85:
                ops = self.memory(frame)
            else:
                ops = self.fused()
            for op in ops:
                self.emit(function, op)
            cost += len(ops)
        return cost

    def advance_state(self, function):
        self.emit(function, f"xorshift {STATE}, t6")
        return 6

    # CONTROL FLOW
    def hammock(self, function, depth):
        skip = self.label("skip")
        pick = self.random.random()
        if pick < 0.4:
            self.emit(function, f"srli t6, {STATE}, {self.random.randint(0, 60)}")
            self.emit(function, f"andi t6, t6, {self.random.choice([1, 3, 7, 15])}")
            self.emit(function, f"{self.random.choice(['beqz', 'bnez'])} t6, {skip}")
        elif pick < 0.7:
            self.emit(function, f"{self.random.choice(BRANCHES)} {self.data()}, {self.data()}, {skip}")
        elif pick < 0.85 and depth > 0:
            self.emit(function, f"andi t6, {LOOP[depth - 1]}, {self.random.choice([1, 2, 3, 4])}")
            self.emit(function, f"bnez t6, {skip}")
        else:
            self.emit(function, f"j {skip}")
        cost = 2 + self.straight(function, self.random.randint(1, 8))
        self.place_label(function, skip)
        return cost

    def loop(self, function, depth, budget):
        counter = LOOP[depth]
        head = self.label("loop")
        pick = self.random.random()
        if pick < 0.5:
            trips = self.random.choice([1, 2, 3, 5, 7, 12, 16, 33, 64, 100])
            self.emit(function, f"li {counter}, {trips}")
        else:
            mask = self.random.choice([3, 7, 15, 31])
            trips = mask + 1
            self.emit(function, f"srli {counter}, {STATE}, {self.random.randint(0, 50)}")
            self.emit(function, f"andi {counter}, {counter}, {mask}")
            self.emit(function, f"addi {counter}, {counter}, 1")
        self.place_label(function, head)
        done = self.label("done") if self.random.random() < 0.25 else None
        if done:
            self.emit(function, f"xor t6, {counter}, {STATE}")
            self.emit(function, f"andi t6, t6, {self.random.choice([7, 15, 31])}")
            self.emit(function, f"beqz t6, {done}")
        inner = self.body(function, depth + 1, max(budget // trips, 8), self.random.randint(1, 4))
        self.emit(function, f"addi {counter}, {counter}, -1")
        if self.random.random() < 0.7:
            self.emit(function, f"bnez {counter}, {head}")
        else:
            self.emit(function, f"bgtz {counter}, {head}")
        if done:
            self.place_label(function, done)
        return 4 + trips * (inner + 5)

    def call(self, function, budget):
        callees = [f for f in self.functions
                   if f.index > function.index and f.cost <= budget and not f.recursive]
        if not callees:
            return 0
        callee = self.random.choice(callees)
        if callee.leaf_link:
            self.emit(function, f"jal {callee.leaf_link}, {callee.name}")
            return callee.cost + 1
        pick = self.random.random()
        if pick < 0.5:
            self.emit(function, f"call {callee.name}")
        elif pick < 0.7:
            self.emit(function, f"jal {callee.name}")
        else:
            self.emit(function, f"la t0, {callee.name}")
            self.emit(function, self.random.choice(["jalr t0", "jalr ra, 0(t0)"]))
        return callee.cost + 2

    def table_call(self, function, budget):
        callees = [f for f in self.functions
                   if f.index > function.index and f.cost <= budget and not f.leaf_link and not f.recursive]
        if len(callees) < 2:
            return 0
        count = self.random.choice([2, 4, 8])
        entries = [self.random.choice(callees) for _ in range(count)]
        table = self.label("calls")
        function.tables.append((table, [entry.name for entry in entries]))
        cost = self.selector(function, table, count)
        self.emit(function, "jalr t0")
        return cost + 1 + max(entry.cost for entry in entries)

    def selector(self, function, table, count):
        # Offsets from the table keep the code position independent for the kernel alias.
        if self.random.random() < 0.7:
            self.emit(function, f"srli t0, {STATE}, {self.random.randint(0, 56)}")
            self.emit(function, f"andi t0, t0, {count - 1}")
        else:
            self.emit(function, f"andi t0, {self.data()}, {count - 1}")
        self.emit(function, f"lla t1, {table}")
        self.emit(function, "sh2add t1, t0, t1")
        self.emit(function, "lw t0, 0(t1)")
        self.emit(function, f"lla t1, {table}")
        self.emit(function, "add t0, t0, t1")
        return 7

    def dispatch(self, function):
        count = self.random.choice([2, 4, 8])
        table = self.label("cases")
        join = self.label("join")
        cases = [self.label("case") for _ in range(count)]
        function.tables.append((table, cases))
        cost = self.selector(function, table, count)
        self.emit(function, "jr t0")
        worst = 0
        for case in cases:
            self.set_rvc(function, self.random.random() < 0.6)
            self.place_label(function, case)
            worst = max(worst, self.straight(function, self.random.randint(1, 12)))
            if case != cases[-1] or self.random.random() < 0.5:
                self.emit(function, f"j {join}")
        self.place_label(function, join)
        return cost + 2 + worst + self.advance_state(function)

    def recursion(self, function):
        target = next((f for f in self.functions if f.recursive), None)
        if target is None:
            return 0
        self.emit(function, f"srli {DEPTH}, {STATE}, {self.random.randint(0, 50)}")
        self.emit(function, f"andi {DEPTH}, {DEPTH}, 63")
        self.emit(function, f"call {target.name}")
        return 3 + target.cost

    # STRADDLING INSTRUCTIONS
    def straddle(self, function):
        size = self.random.choice([32, 32, 64, 64, 4096])
        kind = self.random.random()
        if size == 4096 or self.random.random() < 0.5:
            # Jump over zero halfwords, so the target is the straddling instruction.
            target = self.label("straddle")
            self.emit(function, self.wide(f"j {target}"))
            self.emit(function, f".balign {size}")
            self.emit(function, f".skip {size - 2}")
            self.place_label(function, target)
            cost = 1
        else:
            base = self.label("window")
            self.emit(function, f".balign {size}")
            self.place_label(function, base)
            for _ in range(size // 2 - 1):
                self.emit(function, self.narrow(self.compressed(True)))
            cost = size // 2 - 1
        if kind < 0.5:
            self.emit(function, self.wide(self.alu()))
        elif kind < 0.75:
            over = self.label("over")
            self.emit(function, self.wide(f"{self.random.choice(BRANCHES)} {self.data()}, {self.data()}, {over}"))
            cost += self.straight(function, self.random.randint(1, 4))
            self.place_label(function, over)
        elif kind < 0.9:
            rd = self.data()
            self.emit(function, self.wide(f"lui {rd}, {self.random.randint(1, 0xFFFFF)}"))
            self.emit(function, self.wide(f"addi {rd}, {rd}, {self.random.randint(-2048, 2047)}"))
        else:
            over = self.label("over")
            self.emit(function, self.wide(f"j {over}"))
            self.emit(function, "c.unimp" if self.rvc else "unimp")
            self.place_label(function, over)
        return cost + 2

    # SELF-MODIFYING CODE
    def patch(self, function, depth):
        rd = self.random.choice(NARROW)
        pick = self.random.random()
        if pick < 0.4:
            # The patched instruction follows the fence.i, so its old word is already fetched.
            site = self.label("patch")
            self.emit(function, f"lla t1, {site}")
            self.emit(function, f"li t2, {encode_addi(NUMBER[rd], NUMBER[rd], 0)}")
            if depth > 0:
                self.emit(function, f"andi t0, {LOOP[depth - 1]}, 0x7ff")
                self.emit(function, "slli t0, t0, 20")
                self.emit(function, "or t2, t2, t0")
            else:
                self.emit(function, f"li t0, {self.random.randint(0, 2047) << 20}")
                self.emit(function, "or t2, t2, t0")
            self.set_rvc(function, False)
            self.emit(function, ".balign 4")
            self.emit(function, "sw t2, 0(t1)")
            self.emit(function, "fence.i")
            self.place_label(function, site)
            self.emit(function, f"addi {rd}, {rd}, 0")
            return 9
        if pick < 0.7:
            # A 32-bit instruction at window offset 30 gets one halfword store on each side.
            site = self.label("patch")
            base = self.label("window")
            self.emit(function, f"lla t1, {site}")
            self.emit(function, f"li t2, {encode_addi(NUMBER[rd], NUMBER[rd], self.random.randint(-2048, 2047))}")
            self.emit(function, "sh t2, 0(t1)")
            self.emit(function, "srli t2, t2, 16")
            self.emit(function, "sh t2, 2(t1)")
            self.emit(function, "fence.i")
            self.emit(function, f"j {site}")
            self.emit(function, ".balign 32")
            self.place_label(function, base)
            self.emit(function, ".skip 30")
            self.place_label(function, site)
            self.emit(function, self.wide(f"addi {rd}, {rd}, 1"))
            return 9
        # One halfword store turns a c.li into another c.li.
        site = self.label("patch")
        self.emit(function, f"lla t1, {site}")
        self.emit(function, f"li t2, {encode_c_li(NUMBER[rd], self.small())}")
        self.emit(function, "sh t2, 0(t1)")
        self.emit(function, "fence.i")
        self.emit(function, self.wide(f"call {site}"))
        function.routines.append((site, rd))
        return 8

    # BODIES
    def body(self, function, depth, budget, items):
        cost = 0
        for _ in range(items):
            self.set_rvc(function, self.random.random() < 0.6)
            left = budget - cost
            if left <= 0:
                break
            pick = self.random.random()
            if pick < 0.25:
                cost += self.straight(function, self.random.randint(1, 16))
            elif pick < 0.4:
                cost += self.hammock(function, depth)
            elif pick < 0.52 and depth < len(LOOP) - 1 and left > 40:
                cost += self.loop(function, depth, left)
            elif pick < 0.64:
                cost += self.call(function, left)
            elif pick < 0.69:
                cost += self.table_call(function, left)
            elif pick < 0.77:
                cost += self.dispatch(function)
            elif pick < 0.85:
                cost += self.straddle(function)
            elif pick < 0.9 and left > 500:
                cost += self.recursion(function)
            elif pick < 0.96 and (function.name == "main" or not self.vm):
                cost += self.patch(function, depth)
            else:
                cost += self.straight(function, self.random.randint(1, 3))
        return cost

    def prologue(self, function):
        self.emit(function, "addi sp, sp, -64")
        self.emit(function, "sd ra, 0(sp)")
        for slot, register in enumerate(LOOP):
            self.emit(function, f"sd {register}, {8 * (slot + 1)}(sp)")

    def epilogue(self, function):
        for slot, register in enumerate(LOOP):
            self.emit(function, f"ld {register}, {8 * (slot + 1)}(sp)")
        self.emit(function, "ld ra, 0(sp)")
        self.emit(function, "addi sp, sp, 64")

    def open_main(self):
        main = Function("main", -1)
        self.rvc = None
        self.set_rvc(main, True)
        self.prologue(main)
        self.emit(main, f"li {STATE}, {self.random.randint(1, (1 << 63) - 1)}")
        self.emit(main, f"la {BUFFER}, fuzz_buffer")
        for register in DATA:
            self.emit(main, f"li {register}, {self.random.randint(-(1 << 40), 1 << 40)}")
        return main

    def make_function(self, index, budget):
        name = f"function_{index}"
        pick = self.random.random()
        if pick < 0.15:
            # Alternate link register, as a millicode routine uses it.
            function = Function(name, index, leaf_link="t0")
            self.rvc = None
            self.set_rvc(function, True)
            function.cost = self.straight(function, self.random.randint(1, 10), frame=False)
            self.emit(function, "jr t0")
            return function
        function = Function(name, index)
        self.rvc = None
        self.set_rvc(function, self.random.random() < 0.6)
        self.prologue(function)
        cost = self.body(function, 0, budget, self.random.randint(1, 8))
        self.epilogue(function)
        if self.random.random() < 0.3:
            self.emit(function, "jalr x0, 0(ra)")
        else:
            self.emit(function, "ret")
        function.cost = cost + 20
        return function

    def make_recursion(self):
        function = Function("recurse", 1000)
        function.recursive = True
        end = self.label("bottom")
        self.rvc = None
        self.set_rvc(function, True)
        self.emit(function, f"beqz {DEPTH}, {end}")
        self.emit(function, "addi sp, sp, -64")
        self.emit(function, "sd ra, 0(sp)")
        self.emit(function, f"addi {DEPTH}, {DEPTH}, -1")
        cost = self.straight(function, self.random.randint(0, 4))
        self.emit(function, "call recurse")
        cost += self.straight(function, self.random.randint(0, 4))
        self.emit(function, "ld ra, 0(sp)")
        self.emit(function, "addi sp, sp, 64")
        self.place_label(function, end)
        self.emit(function, "ret")
        function.cost = 64 * (cost + 8)
        return function

    def make_kernel(self, budget):
        function = Function("kernel", -1)
        self.rvc = None
        self.set_rvc(function, False)
        self.emit(function, f"li t0, {ALIAS[self.levels]}")
        self.emit(function, "add sp, sp, t0")
        self.emit(function, f"add {BUFFER}, {BUFFER}, t0")
        rounds = self.random.randint(2, 6)
        self.emit(function, f"li s6, {rounds}")
        head = self.label("round")
        self.place_label(function, head)
        cost = 0
        for root in self.random.sample(["SATP_A", "SATP_B"], 2):
            self.emit(function, f"la t1, {root}")
            self.emit(function, "ld t1, 0(t1)")
            self.emit(function, "csrw satp, t1")
            pick = self.random.random()
            if pick < 0.3:
                self.emit(function, "sfence.vma x0, x0")
            elif pick < 0.5:
                self.emit(function, "li t0, VA_SWAP")
                self.emit(function, "sfence.vma t0, x0")
            for _ in range(self.random.randint(1, 4)):
                self.emit(function, "li t0, VA_SWAP")
                self.emit(function, "jalr t0")
                cost += 4
            safe = [f for f in self.functions if not f.recursive and not f.leaf_link and f.cost < budget // rounds]
            if safe:
                callee = self.random.choice(safe)
                self.emit(function, f"call {callee.name}")
                cost += callee.cost
            cost += self.straight(function, self.random.randint(1, 6), frame=False)
        self.emit(function, "addi s6, s6, -1")
        self.emit(function, f"bnez s6, {head}")
        self.emit(function, "li a0, 0")
        self.place_label(function, "kernel_end")
        self.emit(function, "ecall")
        function.cost = rounds * (cost + 10)
        return function

    def generate(self):
        count = self.random.randint(4, 14)
        share = self.size // 4
        if self.random.random() < 0.7:
            self.functions.append(self.make_recursion())
        for index in reversed(range(count)):
            self.functions.insert(0, self.make_function(index, share))
        kernel = self.make_kernel(self.size // 3) if self.vm else None

        main = self.open_main()
        main.cost = self.body(main, 0, self.size, self.random.randint(8, 20))
        if self.vm:
            self.set_rvc(main, False)
            self.emit(main, f"li a0, {self.levels}")
            self.emit(main, "call vm_setup")
            self.emit(main, "bnez a0, 1f")
            self.emit(main, "la a0, fuzz_phases")
            self.emit(main, "j run_phases")
            self.place_label(main, "1")
            self.emit(main, "li a0, 0x7ff")
            self.emit(main, "j exit")
        else:
            self.epilogue(main)
            self.emit(main, "li a0, 0")
            self.emit(main, "ret")
        return main, kernel

    def write(self, out):
        main, kernel = self.generate()
        out.write(f"// Written by sw/fuzz.py --seed {self.seed} --size {self.size}\n")
        out.write('#include "common.h"\n\n')
        out.write(f"#define LEVELS {self.levels}\n")
        out.write(f"#define ALIAS {ALIAS[self.levels]}\n")
        out.write("#define SATP_A (vm_satp_a + 8 * (LEVELS - 3))\n")
        out.write("#define SATP_B (vm_satp_b + 8 * (LEVELS - 3))\n\n")
        out.write("  .text\n  .option norelax\n\n  .globl main\n")
        for function in [main] + ([kernel] if kernel else []) + self.functions:
            out.write("\n  .balign 4\n" if function.name != "main" else "")
            out.write(f"{function.name}:\n")
            out.write("\n".join(function.lines) + "\n")
            for site, register in function.routines:
                out.write(f"  .option rvc\n{site}:\n  c.li {register}, 0\n  ret\n")
            for table, entries in function.tables:
                out.write(f"  .balign 4\n{table}:\n")
                for entry in entries:
                    out.write(f"  .word {entry} - {table}\n")
        out.write("\n  .data\n  .balign 64\nfuzz_buffer:\n  .fill 36, 8, 0x5a5a0f0f3c3cc3c3\n")
        if kernel:
            out.write("\n  .balign 8\nfuzz_phases:\n")
            out.write("  .dword kernel + ALIAS, 1, SATP_A, CAUSE_ECALL_S, 0, kernel_end + ALIAS, 0, 0, 0, 0, 0, 0\n")
            out.write("  .dword 0\n")


# MICRO-OP CACHE PROFILE
# The selectors steer the transfers of the packed lines, so random operations
# never write them.
SELECTORS = ["a5", "s1"]
CACHE_DATA = [register for register in DATA if register not in SELECTORS]
CACHE_NARROW = [register for register in NARROW if register not in SELECTORS]
PASS_COUNT = "s7"
REPEAT = "s8"
PASSES_LEFT = "s9"
PATTERNS = [[4, 4], [2, 4, 2], [2, 2, 2, 2], [4, 2, 2], [2, 2, 4]]


class CacheGenerator(Generator):
    data_registers = CACHE_DATA
    narrow_registers = CACHE_NARROW

    def __init__(self, seed, size):
        self.random = random.Random(seed)
        self.seed = seed
        self.size = size
        self.label_count = 0
        self.functions = []
        self.rvc = True
        self.pages = []
        self.entries = []
        self.variants = []

    # PACKED LINES
    def operation(self):
        if self.random.random() < 0.65:
            return self.narrow(self.compressed(False)), 2
        return self.wide(self.alu()), 4

    def transfer(self):
        pick = self.random.random()
        first, second = self.random.sample(SELECTORS, 2)
        if pick < 0.5:
            return self.narrow(f"c.{self.random.choice(['beqz', 'bnez'])} {first}, {{}}"), 2
        if pick < 0.92:
            op = self.random.choice(["beq", "bne", "bltu", "bgeu"])
            return self.wide(f"{op} {first}, {self.random.choice([second, 'zero'])}, {{}}"), 4
        return self.narrow("c.j {}"), 2

    def fill(self, room):
        # Items of exactly room bytes, transfers left out
        items = []
        while room > 0:
            text, size = self.operation()
            if size > room:
                text, size = self.narrow(self.compressed(False)), 2
            items.append([text, size, None])
            room -= size
        return items

    def packed(self, room, transfers):
        items = []
        used = 0
        while True:
            pick = self.random.random()
            if transfers and pick < 0.45:
                text, size = self.transfer()
                transfers -= 1
                target = True
            elif 0.45 <= pick < 0.55:
                text, size, target = self.narrow(f"c.srli {SELECTORS[0]}, 1"), 2, None
            else:
                (text, size), target = self.operation(), None
            if used + size > room:
                break
            items.append([text, size, target])
            used += size
        return items, used

    def resolve(self, name, items, first, last):
        # Forward targets only, no further than three items on
        for index in range(first, last):
            if items[index][2] is True:
                target = self.random.randint(index + 1, min(last, index + 3))
                items[index][0] = items[index][0].format(f"{name}_{target}")

    def emit_items(self, page, name, items):
        for index, (text, size, target) in enumerate(items):
            page.append(f"{name}_{index}:")
            page.append("  " + text)

    def line(self, page, name, room):
        # The end is a return or a jump to an earlier line that returns.
        tails = [entry for entry in self.entries if entry[1] == "ret"]
        tail = tails and self.random.random() < 0.25
        end_size = 4 if tail else 2
        items, _ = self.packed(room - end_size, self.random.randint(3, 6) * room // 64)
        if tail:
            items.append([self.wide(f"j {self.random.choice(tails)[0]}"), 4, None])
        else:
            items.append(["c.jr ra", 2, None])
        self.resolve(name, items, 0, len(items) - 1)
        entries = {0} | set(self.random.sample(range(len(items)), min(len(items), self.random.randint(0, 3))))
        self.emit_items(page, name, items)
        for index in sorted(entries):
            self.entries.append((f"{name}_{index}", "tail" if tail else "ret"))

    def patched(self, page, name, offset):
        # The site is rewritten between passes with instructions of other
        # lengths, and it crosses a window end (offset 28) or a line end (60).
        site = self.random.choice([28, 60])
        start = self.random.randrange(0, min(site, 24) + 1, 2)
        prefix = self.fill(site - start)
        count = self.random.choice([2, 4])
        for pattern in self.random.sample(PATTERNS, count):
            data = b""
            for size in pattern:
                rd = NUMBER[self.random.choice(CACHE_DATA)]
                if size == 4:
                    data += encode_addi(rd, rd, self.random.randint(-2048, 2047)).to_bytes(4, "little")
                else:
                    data += encode_c_li(rd, self.small()).to_bytes(2, "little")
            self.variants.append((int.from_bytes(data[:4], "little"), int.from_bytes(data[4:], "little")))
        suffix, _ = self.packed(128 - site - 8 - 2, self.random.randint(1, 3))
        suffix.append(["c.jr ra", 2, None])
        page.append(f"  place {page[0][:-1]}, {offset + start}")
        self.emit_items(page, name, prefix)
        page.append(f"{name}_site:")
        page.append(f"  .word {self.variants[0][0]:#x}, {self.variants[0][1]:#x}")
        tail = f"{name}_after"
        self.resolve(tail, suffix, 0, len(suffix) - 1)
        self.emit_items(page, tail, suffix)
        return f"{name}_0", f"{name}_site", count

    # DRIVER
    def entry(self):
        # Most calls enter a line at its start, so its transfers all run.
        label = self.random.choice(self.entries)[0]
        if self.random.random() < 0.6:
            label = label.rsplit("_", 1)[0] + "_0"
        return label

    def call_entry(self, function, label):
        self.emit(function, self.random.choice([f"call {label}", f"jal {label}"]))

    def table_entry(self, function, source):
        count = self.random.choice([2, 4, 8])
        table = self.label("entries")
        function.tables.append((table, [self.entry() for _ in range(count)]))
        self.emit(function, f"srli t0, {source}, {self.random.randint(0, 8)}")
        self.emit(function, f"andi t0, t0, {count - 1}")
        self.emit(function, f"lla t1, {table}")
        self.emit(function, "sh2add t1, t0, t1")
        self.emit(function, "lw t0, 0(t1)")
        self.emit(function, f"lla t1, {table}")
        self.emit(function, "add t0, t0, t1")
        self.emit(function, "jalr t0")

    def generate(self):
        # Lines of a few sets, one per page and set, so more than 8 lines of
        # an I-cache set take turns while they are hot.
        sets = sorted(self.random.sample(range(0, 64, 2), self.random.randint(1, 3)))
        for index in range(self.random.randint(3, 14)):
            page = [f"cache_page_{index}:"]
            for position, line in enumerate(sets):
                # The assembler sizes forward branches long before it relaxes
                # them, so a line followed by another keeps a line of slack
                # to its .org.
                limit = (sets[position + 1] - line - 1) * 64 if position + 1 < len(sets) else (64 - line) * 64
                room = min(self.random.choice([64, 64, 96, 128]), limit)
                page.append(f"  place cache_page_{index}, {line * 64}")
                self.line(page, f"line_{index}_{line}", room)
            self.pages.append(page)
        patch_page = [f"cache_page_{len(self.pages)}:"]
        routine, site, count = self.patched(patch_page, "patched", self.random.choice(sets) * 64)
        self.pages.append(patch_page)

        # pass body, entered at any privilege and left by ecall
        body = Function("pass_body", 0)
        self.rvc = None
        self.set_rvc(body, True)
        hot = [self.entry() for _ in range(self.random.randint(2, 6))]
        sequence = [self.entry() for _ in range(self.random.randint(6, 18))]
        repeats = self.random.randint(1, 6)
        self.straight(body, self.random.randint(1, 4), frame=False)
        self.emit(body, f"li {REPEAT}, {repeats}")
        head = self.label("repeat")
        self.place_label(body, head)
        for label in hot:
            self.call_entry(body, label)
        if self.random.random() < 0.5:
            self.call_entry(body, routine)
        self.emit(body, f"addi {REPEAT}, {REPEAT}, -1")
        self.emit(body, f"bnez {REPEAT}, {head}")
        for label in sequence:
            if self.random.random() < 0.2:
                self.straight(body, self.random.randint(1, 3), frame=False)
            self.call_entry(body, label)
        self.table_entry(body, self.random.choice([PASS_COUNT, STATE]))
        self.emit(body, "ecall")
        cost = 10 + repeats * (len(hot) * 12 + 12) + len(sequence) * 14 + 30

        # passes in M-mode, with the patch and the privilege of each pass
        main = self.open_main()
        self.emit(main, "la t0, pass_trap")
        self.emit(main, "csrw mtvec, t0")
        passes = max(16, min(200, self.size // (cost + 60)))
        self.emit(main, f"li {PASS_COUNT}, 0")
        self.emit(main, f"li {PASSES_LEFT}, {passes}")
        self.place_label(main, "pass_loop")
        self.emit(main, f"addi {PASS_COUNT}, {PASS_COUNT}, 1")
        mask = self.random.choice([3, 7])
        if self.random.random() < 0.7:
            source = PASS_COUNT
        else:
            source = STATE
            self.advance_state(main)
        self.emit(main, f"andi {SELECTORS[0]}, {source}, {mask}")
        self.emit(main, f"srli {SELECTORS[1]}, {source}, {self.random.randint(1, 3)}")
        self.emit(main, f"andi {SELECTORS[1]}, {SELECTORS[1]}, 1")
        for _ in range(self.random.randint(0, 3)):
            self.call_entry(main, routine)
        every = self.random.choice([2, 4, 8])
        skip = self.label("keep")
        self.emit(main, f"andi t0, {PASS_COUNT}, {every - 1}")
        self.emit(main, f"bnez t0, {skip}")
        self.emit(main, f"srli t0, {PASS_COUNT}, {every.bit_length() - 1}")
        self.emit(main, f"andi t0, t0, {count - 1}")
        self.emit(main, "slli t0, t0, 3")
        self.emit(main, "lla t1, patch_variants")
        self.emit(main, "add t1, t1, t0")
        self.emit(main, "lw t2, 0(t1)")
        self.emit(main, "lw t5, 4(t1)")
        self.emit(main, f"lla t1, {site}")
        self.emit(main, "sw t2, 0(t1)")
        self.emit(main, "sw t5, 4(t1)")
        self.emit(main, "fence.i")
        for _ in range(self.random.randint(1, 3)):
            self.call_entry(main, routine)
        self.place_label(main, skip)
        self.emit(main, f"andi t0, {PASS_COUNT}, 3")
        self.emit(main, "lla t1, pass_privileges")
        self.emit(main, "add t1, t1, t0")
        self.emit(main, "lbu t0, 0(t1)")
        self.emit(main, "li t1, MSTATUS_MPP_MASK")
        self.emit(main, "csrc mstatus, t1")
        self.emit(main, f"slli t0, t0, MSTATUS_MPP_SHIFT")
        self.emit(main, "csrs mstatus, t0")
        self.emit(main, "lla t0, pass_body")
        self.emit(main, "csrw mepc, t0")
        self.emit(main, "mret")
        self.place_label(main, "pass_done")
        self.emit(main, f"addi {PASSES_LEFT}, {PASSES_LEFT}, -1")
        self.emit(main, f"beqz {PASSES_LEFT}, 1f")
        self.emit(main, "j pass_loop")
        self.place_label(main, "1")
        self.emit(main, "la t0, trap_unexpected")
        self.emit(main, "csrw mtvec, t0")
        self.epilogue(main)
        self.emit(main, "li a0, 0")
        self.emit(main, "ret")
        privileges = [self.random.choice([3, 1, 0]) for _ in range(4)]
        if all(privilege == 3 for privilege in privileges):
            privileges[self.random.randrange(4)] = self.random.choice([1, 0])
        self.privileges = privileges
        return main, body

    def write(self, out):
        main, body = self.generate()
        out.write(f"// Written by sw/fuzz.py --profile uopc --seed {self.seed} --size {self.size}\n")
        out.write('#include "common.h"\n\n')
        out.write("  .text\n  .option norelax\n\n  .globl main\n")
        for function in [main, body]:
            out.write(f"\n  .balign 4\n{function.name}:\n")
            out.write("\n".join(function.lines) + "\n")
            for table, entries in function.tables:
                out.write(f"  .balign 4\n{table}:\n")
                for entry in entries:
                    out.write(f"  .word {entry} - {table}\n")

        # Only ecalls end a pass, any other trap ends the run.
        out.write("\n  .balign 4\npass_trap:\n  csrr t0, mcause\n")
        for cause in ["CAUSE_ECALL_M", "CAUSE_ECALL_S", "CAUSE_ECALL_U"]:
            out.write(f"  li t1, {cause}\n  beq t0, t1, 1f\n")
        out.write("  j trap_unexpected\n1:\n  j pass_done\n")
        out.write("\n  .option rvc\n")
        for page in self.pages:
            out.write("\n  .balign 4096\n")
            out.write("\n".join(page) + "\n")
        out.write("\n  .data\n  .balign 64\nfuzz_buffer:\n  .fill 36, 8, 0x5a5a0f0f3c3cc3c3\n")
        out.write("\n  .balign 8\npatch_variants:\n")
        for low, high in self.variants:
            out.write(f"  .word {low:#x}, {high:#x}\n")
        out.write("pass_privileges:\n  .byte " + ", ".join(str(p) for p in self.privileges) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--size", type=int, default=40000, help="rough dynamic instruction budget")
    parser.add_argument("--output", default="-")
    parser.add_argument("--profile", choices=["mixed", "uopc"], default="mixed",
                        help="uopc packs short blocks into few micro-op cache sets")
    args = parser.parse_args()
    generator = (CacheGenerator if args.profile == "uopc" else Generator)(args.seed, args.size)
    if args.output == "-":
        generator.write(sys.stdout)
    else:
        with open(args.output, "w") as out:
            generator.write(out)


if __name__ == "__main__":
    main()
