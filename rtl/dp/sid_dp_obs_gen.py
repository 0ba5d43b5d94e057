#!/usr/bin/env python3
"""Writes sid_dp_obs_rom.sv, the observer segment of the control datapath's programs.

The observer instructions of each program are list-scheduled into the issue slots that the
program leaves empty, read from sid_dp_rom.sv, and past the program's report where they do not
fit. A result is read six slots after its instruction at the earliest. A value of the program is
read only inside the slots in which the program holds it, and a state is written only after every
read of its previous value. Every write but the entry's lands by the observer's report; the two
entry instructions may issue up to the report word itself and land while the entry waits after
done. The temporaries are assigned registers by their live ranges.
The program entries and the slots in which a program holds a value that the observer reads are
listed below by hand, from sid_dp_pkg.sv and sid_dp_rom.sv, and must follow any change there.
"""

import random
import re
import sys
from pathlib import Path

LATENCY = 6
# seeded retries of the list schedule below the first report offset that fits
RETRIES = 50
ENTRY = ("SRC_OBS_OUT_A", "SRC_OBS_OUT_B")
HERE = Path(__file__).resolve().parent
STATES = {"IA": "SRC_OBS_IA", "IB": "SRC_OBS_IB", "EA": "SRC_OBS_EA", "EB": "SRC_OBS_EB",
          "PA": "SRC_OBS_PA", "PB": "SRC_OBS_PB"}
TEMPS = 16

# entry of each program in the main ROM, offsets read after the program's first word
PROGRAMS = {"PI": "PC_PI", "DEADBEAT": "PC_DEADBEAT", "HYST": "PC_HYST"}


def program_slots(rom_text):
    """Offsets with an arithmetic instruction and the report offset of each program."""
    entries = {"PC_PI": 0, "PC_DEADBEAT": 92, "PC_HYST": 400, "PC_PREPARE": 256,
               "PC_PREPARE_SPARE": 384}
    busy = {name: set() for name in PROGRAMS}
    report = {}
    header = re.compile(r"^\s*(?:(PC_\w+)\s*\+\s*)?9'd(\d+):\s*(.*)$")
    lines = rom_text.splitlines()
    for index, line in enumerate(lines):
        match = header.match(line)
        if not match:
            continue
        base = entries[match.group(1) or "PC_PI"]
        pc = base + int(match.group(2))
        body = match.group(3)
        if body.strip() == "begin":
            body = lines[index + 1]
        owner = None
        for name, entry in PROGRAMS.items():
            start = entries[entry]
            if start <= pc < start + 128 and (owner is None or start > entries[PROGRAMS[owner]]):
                owner = name
        if owner is None or pc >= 256 and owner != "HYST":
            continue
        offset = pc - entries[PROGRAMS[owner]]
        if "control(CTL_REPORT)" in body:
            report[owner] = offset
        elif re.search(r"instr_o = (mac|msub|make_coef)\(", body):
            busy[owner].add(offset)
    return busy, report


class Op:
    """One observer instruction: dst = c +/- a * b, with its reads listed for the schedule."""

    def __init__(self, name, dst, kind, a, b_sel, b, c, shift, pred=None, alt=None,
                 neg_c=False):
        self.name = name
        self.dst = dst
        self.kind = kind
        self.a = a
        self.b_sel = b_sel
        self.b = b
        self.c = c
        self.shift = shift
        self.pred = pred
        self.alt = alt
        self.neg_c = neg_c
        self.pc = None

    def reads(self):
        values = [self.a, self.c, self.alt]
        if self.b_sel in ("B_NORM", "B_TRIG_HI", "B_TRIG_LO", "B_RECIP", "B_RSQRT",
                          "B_RSQRT_SQ"):
            values.append(self.b)
        return [v for v in values if v is not None]


def common_ops(reseed):
    ops = []

    def op(*args, **kwargs):
        ops.append(Op(*args, **kwargs))

    # speed, saliency factor and angle of the interval
    op("w", "t:w", "mac", "SRC_OMEGA_OBS", "B_PRM", "PRM_WSCALE", "SRC_ZERO", "SH_OMEGA")
    op("wc", "t:wc", "mac", "t:w", "B_COEF", "COEF_OBS_SALIENCY", "SRC_ZERO", "SH_WIDE")
    op("phi", "t:phi", "mac", "t:w", "B_PRM", "PRM_TS", "SRC_ZERO", "SH_WIDE")
    op("q", "t:q", "mac", "t:phi", "B_NORM", "t:phi", "SRC_ZERO", "SH_WIDE")

    # rotation series, C - 1 = q (-1/2 + q/24 - q^2/720), S = phi + phi q (-1/6 + q/120 - q^2/5040)
    op("y1", "t:y1", "msub", "t:q", "B_CONST", "K_INV_720", "SRC_TWENTY_FOURTH", "SH_WIDE")
    op("y2", "t:y2", "mac", "t:q", "B_NORM", "t:y1", "SRC_ONE", "SH_WIDE + 8'sd1", neg_c=True)
    op("cm", "t:cm", "mac", "t:q", "B_NORM", "t:y2", "SRC_ZERO", "SH_WIDE - 8'sd1")
    op("z1", "t:z1", "msub", "t:q", "B_CONST", "K_INV_5040", "SRC_HUNDRED_TWENTIETH", "SH_WIDE")
    op("z2", "t:z2", "mac", "t:q", "B_NORM", "t:z1", "SRC_SIXTH", "SH_WIDE", neg_c=True)
    op("z3", "t:z3", "mac", "t:q", "B_NORM", "t:z2", "SRC_ZERO", "SH_WIDE")
    op("s", "t:s", "mac", "t:phi", "B_NORM", "t:z3", "t:phi", "SH_WIDE")

    # re-seed: |e| by one newton-raphson step of the inverse square root, then |e| J (cos, sin)
    if reseed:
        reseed_ops(op)
    rest_ops(op)
    if not reseed:
        for item in ops:
            for field in ("a", "b", "c", "alt"):
                value = getattr(item, field)
                if value in ("EA2", "EB2"):
                    setattr(item, field, value[:2] + "0")
    return ops


def reseed_ops(op):
    op("sq1", "t:sq1", "mac", "EA0", "B_NORM", "EA0", "SRC_ZERO", "SH_WIDE")
    op("sq", "t:sq", "mac", "EB0", "B_NORM", "EB0", "t:sq1", "SH_WIDE")
    op("nr", "t:nr", "msub", "t:sq", "B_RSQRT_SQ", "t:sq", "SRC_HALF", "SH_HALF")
    op("mag0", "t:mag0", "mac", "t:sq", "B_RSQRT", "t:sq", "SRC_ZERO", "SH_WIDE")
    op("mag", "t:mag", "mac", "t:mag0", "B_NORM", "t:nr", "t:mag0", "SH_WIDE")
    op("ea1", "EA1", "msub", "t:mag", "B_TRIG_HI", "SRC_SIN_PARK", "SRC_ZERO", "SH_WIDE",
       pred="PRED_OMEGA_SIGN")
    op("ea2", "EA2", "msub", "t:mag", "B_TRIG_LO", "SRC_SIN_PARK", "EA1", "SH_WIDE",
       pred="PRED_OMEGA_SIGN")
    op("eb1", "EB1", "mac", "t:mag", "B_TRIG_HI", "SRC_COS_PARK", "SRC_ZERO", "SH_WIDE",
       pred="PRED_OMEGA_SIGN")
    op("eb2", "EB2", "mac", "t:mag", "B_TRIG_LO", "SRC_COS_PARK", "EB1", "SH_WIDE",
       pred="PRED_OMEGA_SIGN")


def rest_ops(op):
    # back emf turned by the interval's angle
    op("ra1", "t:ra1", "mac", "EA2", "B_NORM", "t:cm", "EA2", "SH_WIDE")
    op("ra", "t:ra", "msub", "EB2", "B_NORM", "t:s", "t:ra1", "SH_WIDE")
    op("rb1", "t:rb1", "mac", "EB2", "B_NORM", "t:cm", "EB2", "SH_WIDE")
    op("rb", "t:rb", "mac", "EA2", "B_NORM", "t:s", "t:rb1", "SH_WIDE")

    # voltage of the interval as a fraction of the dc link, V c (2 t0 - t1 - t2, t1 - t2) / N
    op("ma1", "t:ma1", "mac", "SRC_OBS_TA", "B_COEF", "COEF_INV_INTERVAL", "SRC_ZERO", "SH_SAMPLE")
    op("mb1", "t:mb1", "mac", "SRC_OBS_TB", "B_COEF", "COEF_INV_INTERVAL", "SRC_ZERO", "SH_SAMPLE")
    op("ma", "t:ma", "mac", "t:ma1", "B_CONST", "K_ONE_THIRD", "SRC_ZERO", "SH_WIDE")
    op("mb", "t:mb", "mac", "t:mb1", "B_CONST", "K_INV_SQRT3", "SRC_ZERO", "SH_WIDE")

    # prediction, i + (Ts/Ld) (v - e - R i) + w c J i_prev; nothing predicted after a restart
    op("ua1", "t:ua1", "mac", "IA0", "B_PRM", "PRM_R", "EA2", "SH_WIDE")
    op("ub1", "t:ub1", "mac", "IB0", "B_PRM", "PRM_R", "EB2", "SH_WIDE")
    op("ua", "t:ua", "mac", "p:V", "B_NORM", "t:ma", "t:ua1", "SH_WIDE", neg_c=True)
    op("ub", "t:ub", "mac", "p:V", "B_NORM", "t:mb", "t:ub1", "SH_WIDE", neg_c=True)
    op("pa1", "t:pa1", "mac", "t:ua", "B_COEF", "COEF_TS_LD", "IA0", "SH_WIDE",
       pred="PRED_RESTART_KILL")
    op("pb1", "t:pb1", "mac", "t:ub", "B_COEF", "COEF_TS_LD", "IB0", "SH_WIDE",
       pred="PRED_RESTART_KILL")
    op("pa", "t:pa", "msub", "PB0", "B_NORM", "t:wc", "t:pa1", "SH_WIDE")
    op("pb", "t:pb", "mac", "PA0", "B_NORM", "t:wc", "t:pb1", "SH_WIDE")

    # innovation and correction; a restart takes the measured current and a zero back emf
    op("da", "t:da", "msub", "t:pa", "B_CONST", "K_ONE", "PA9", "SH_WIDE")
    op("db", "t:db", "msub", "t:pb", "B_CONST", "K_ONE", "PB9", "SH_WIDE")
    op("ia", "IA1", "mac", "t:da", "B_PRM", "PRM_OBS_G1", "t:pa", "SH_WIDE",
       pred="PRED_RESTART_ALT", alt="t:da")
    op("ib", "IB1", "mac", "t:db", "B_PRM", "PRM_OBS_G1", "t:pb", "SH_WIDE",
       pred="PRED_RESTART_ALT", alt="t:db")
    op("ea", "EA3", "msub", "t:da", "B_PRM", "PRM_OBS_G2", "t:ra", "SH_WIDE",
       pred="PRED_RESTART_KILL")
    op("eb", "EB3", "msub", "t:db", "B_PRM", "PRM_OBS_G2", "t:rb", "SH_WIDE",
       pred="PRED_RESTART_KILL")

    # entry emf turned back by half the interval's angle, e + (phi/2) (e_b, -e_a)
    op("oa", "SRC_OBS_OUT_A", "mac", "EB3", "B_NORM", "t:phi", "EA3", "SH_WIDE - 8'sd1")
    op("ob", "SRC_OBS_OUT_B", "msub", "EA3", "B_NORM", "t:phi", "EB3", "SH_WIDE - 8'sd1")


def measured_ops(program):
    """Measured current i[k] into i_prev, the last version named PA9 and PB9."""
    ops = []

    def op(*args, **kwargs):
        ops.append(Op(*args, **kwargs))

    if program == "HYST":
        # the beta current is held in a temporary, because i_prev is written only after its reads
        op("ibeta", "t:ibeta", "mac", "p:IBETA", "B_CONST", "K_ONE", "SRC_ZERO", "SH_WIDE")
        op("ka", "PA9", "mac", "p:IALPHA", "B_CONST", "K_ONE", "SRC_ZERO", "SH_WIDE")
        op("kb", "PB9", "mac", "t:ibeta", "B_CONST", "K_ONE", "SRC_ZERO", "SH_WIDE")
        return ops
    if program == "PI":
        # sample correction s (Ts/L) (U - P) from the states, beta current again from the channels
        op("dud", "t:dud", "msub", "p:VPREV_D", "B_CONST", "K_ONE", "p:VLAST_D", "SH_WIDE")
        op("duq", "t:duq", "msub", "p:VPREV_Q", "B_CONST", "K_ONE", "p:VLAST_Q", "SH_WIDE")
        op("xd", "t:xd", "mac", "t:dud", "B_COEF", "COEF_TS_LD", "SRC_ZERO", "SH_WIDE")
        op("xq", "t:xq", "mac", "t:duq", "B_COEF", "COEF_TS_LQ", "SRC_ZERO", "SH_WIDE")
        op("cd", "t:cd", "mac", "t:xd", "B_NORM", "SRC_SHARE", "SRC_ZERO", "SH_WIDE")
        op("cq", "t:cq", "mac", "t:xq", "B_NORM", "SRC_SHARE", "SRC_ZERO", "SH_WIDE")
        op("ibeta", "t:ibeta", "msub", "p:IC", "B_CONST", "K_INV_SQRT3", "p:TB", "SH_WIDE")
        alpha, beta = "p:IALPHA", "t:ibeta"
    else:
        # the program's corrected currents turned back by the park pair in exact parts
        op("ka1", "t:ka1", "mac", "p:ID", "B_TRIG_HI", "SRC_COS_PARK", "SRC_ZERO", "SH_WIDE")
        op("ka2", "t:ka2", "mac", "p:ID", "B_TRIG_LO", "SRC_COS_PARK", "t:ka1", "SH_WIDE")
        op("ka3", "t:ka3", "msub", "p:IQ", "B_TRIG_HI", "SRC_SIN_PARK", "t:ka2", "SH_WIDE")
        op("ka", "PA9", "msub", "p:IQ", "B_TRIG_LO", "SRC_SIN_PARK", "t:ka3", "SH_WIDE")
        op("kb1", "t:kb1", "mac", "p:ID", "B_TRIG_HI", "SRC_SIN_PARK", "SRC_ZERO", "SH_WIDE")
        op("kb2", "t:kb2", "mac", "p:ID", "B_TRIG_LO", "SRC_SIN_PARK", "t:kb1", "SH_WIDE")
        op("kb3", "t:kb3", "mac", "p:IQ", "B_TRIG_HI", "SRC_COS_PARK", "t:kb2", "SH_WIDE")
        op("kb", "PB9", "mac", "p:IQ", "B_TRIG_LO", "SRC_COS_PARK", "t:kb3", "SH_WIDE")
        return ops
    op("ka1", "t:ka1", "msub", "t:cd", "B_NORM", "SRC_COS_PARK", alpha, "SH_TRIG")
    op("ka", "PA9", "mac", "t:cq", "B_NORM", "SRC_SIN_PARK", "t:ka1", "SH_TRIG")
    op("kb1", "t:kb1", "msub", "t:cd", "B_NORM", "SRC_SIN_PARK", beta, "SH_TRIG")
    op("kb", "PB9", "msub", "t:cq", "B_NORM", "SRC_COS_PARK", "t:kb1", "SH_TRIG")
    return ops


# values of each program: register and the offsets [first, last) in which it holds the value
# with no write of the register in flight
PROGRAM_VALUES = {
    "PI": {"V": ("R_V", 19, 999), "IALPHA": ("R_IALPHA", 20, 64), "IC": ("R_IC", 8, 40),
           "TB": ("R_TB", 12, 45), "VLAST_D": ("SRC_VLAST_D", 0, 79),
           "VLAST_Q": ("SRC_VLAST_Q", 0, 80), "VPREV_D": ("SRC_VPREV_D", 0, 71),
           "VPREV_Q": ("SRC_VPREV_Q", 0, 72)},
    "DEADBEAT": {"V": ("R_V", 56, 999), "ID": ("R_ID", 51, 999), "IQ": ("R_IQ", 48, 999)},
    "HYST": {"V": ("R_V", 21, 999), "IALPHA": ("H_IALPHA", 20, 999),
             "IBETA": ("H_IBETA", 18, 76)},
}


def version(value):
    """State and version of a state value such as EA2, else None."""
    match = re.fullmatch(r"(IA|IB|EA|EB|PA|PB)(\d)", value or "")
    return (match.group(1), int(match.group(2))) if match else None


def schedule(program, reseed, busy, report):
    """Latest placement below a trial report offset, the first trial that fits, then shorter
    trials with the priorities perturbed by a seeded draw, while one of the draws fits."""
    for end in range(report, report + 200):
        ops = common_ops(reseed) + measured_ops(program)
        if place(program, ops, busy, report, end, {}):
            break
    else:
        sys.exit(f"{program}: no schedule")
    draw = random.Random(f"{program}{reseed}")
    while end > report:
        for _ in range(RETRIES):
            trial = common_ops(reseed) + measured_ops(program)
            jitter = {op.name: draw.uniform(0.0, 3.0) for op in trial}
            if place(program, trial, busy, report, end - 1, jitter):
                ops = trial
                end -= 1
                break
        else:
            break
    return ops, end


def place(program, ops, busy, report, end, jitter):
    """Reverse list schedule: each slot from the last one down takes the instruction that has
    the longest path from the job's start, among those whose readers are placed."""
    values = PROGRAM_VALUES[program]
    producer = {op.dst: op for op in ops}
    readers = {}
    for op in ops:
        for value in op.reads():
            readers.setdefault(value, []).append(op)

    # successors with the least distance: readers of the result, and the writer of a state's next
    # version after each reader of the previous one
    after = {op.name: [] for op in ops}
    for op in ops:
        for reader in readers.get(op.dst, []):
            after[op.name].append((reader, LATENCY))
    for op in ops:
        if version(op.dst):
            state, number = version(op.dst)
            older = [v for v in list(producer) + [f"{state}0"]
                     if version(v) and version(v)[0] == state and version(v)[1] < number]
            previous = max(older, key=lambda v: version(v)[1])
            for reader in readers.get(previous, []):
                if reader is not op:
                    after[reader.name].append((op, 1))

    # earliest free slot after the program values and the instructions before
    earliest = {}

    def first(op):
        if op.name not in earliest:
            start = 0
            for value in op.reads():
                if value in producer:
                    start = max(start, first(producer[value]) + LATENCY)
                elif value.startswith("p:"):
                    start = max(start, values[value[2:]][1])
            while start < report and start in busy:
                start += 1
            earliest[op.name] = start
        return earliest[op.name]

    for op in ops:
        first(op)

    pending = list(ops)
    for pc in range(end, -1, -1):
        if pc < report and pc in busy:
            continue
        candidates = []
        for op in pending:
            if pc < earliest[op.name] or pc > end - LATENCY + 1 and op.dst not in ENTRY:
                continue
            if any(v.startswith("p:") and pc >= values[v[2:]][2] for v in op.reads()):
                continue
            if all(succ.pc is not None and succ.pc >= pc + gap for succ, gap in after[op.name]):
                candidates.append((-earliest[op.name] - jitter.get(op.name, 0.0), op.name, op))
        if candidates:
            candidates.sort(key=lambda item: item[:2])
            chosen = candidates[0][2]
            chosen.pc = pc
            pending.remove(chosen)
        if not pending:
            return True
    return False


def allocate(ops):
    """Registers of the temporaries by live range, first fit."""
    last = {}
    for op in ops:
        for value in op.reads():
            last[value] = max(last.get(value, 0), op.pc)
    ranges = sorted((op.pc, last[op.dst], op.dst) for op in ops if op.dst.startswith("t:"))
    free_at = [-1] * TEMPS
    register = {}
    for start, stop, value in ranges:
        for index in range(TEMPS):
            if free_at[index] < start:
                register[value] = index
                free_at[index] = stop
                break
        else:
            sys.exit("out of observer temporaries")
    return register


def operand(value, register, program):
    if value is None:
        return "SRC_ZERO"
    if value.startswith("t:"):
        return f"O{register[value]}"
    if value.startswith("p:"):
        return PROGRAM_VALUES[program][value[2:]][0]
    if version(value):
        return STATES[version(value)[0]]
    return value


def b_operand(op, register, program):
    if op.b_sel in ("B_PRM", "B_COEF"):
        return f"SRC_W'({op.b})"
    return operand(op.b, register, program)


def emit(program, ops, end, register, width):
    lines = []
    for op in sorted(ops, key=lambda item: item.pc):
        call = (f"{op.kind}({operand(op.dst, register, program)}, "
                f"{operand(op.a, register, program)}, {op.b_sel}, "
                f"{b_operand(op, register, program)}, {operand(op.c, register, program)}, "
                f"{op.shift})")
        extras = []
        if op.neg_c:
            extras.append("instr_o.neg_c = 1'b1;")
        if op.pred:
            extras.append(f"instr_o.pred = {op.pred};")
        if op.alt:
            extras.append(f"instr_o.alt = {operand(op.alt, register, program)};")
        label = f"{width}'d{op.pc}"
        if op.pc == end:
            extras.append("instr_o.ctl = CTL_REPORT;")
        if extras:
            lines.append(f"          {label}: begin  // {op.name}")
            lines.append(f"            instr_o = {call};")
            lines.extend(f"            {extra}" for extra in extras)
            lines.append("          end")
        else:
            lines.append(f"          {label}: instr_o = {call};  // {op.name}")
    if all(op.pc != end for op in ops):
        lines.append(f"          {width}'d{end}: instr_o = control(CTL_REPORT);")
    return lines


def main():
    rom = (HERE / "sid_dp_rom.sv").read_text()
    out = Path(sys.argv[1]) if len(sys.argv) > 1 else HERE / "sid_dp_obs_rom.sv"
    busy, report = program_slots(rom)
    width = 8
    body = []
    registers = 0
    for program in PROGRAMS:
        for reseed in (False, True):
            ops, end = schedule(program, reseed, busy[program], report[program])
            register = allocate(ops)
            registers = max(registers, max(register.values()) + 1)
            free = len(set(range(report[program])) - busy[program])
            print(f"{program}{' re-seed' if reseed else ''}: {len(ops)} observer instructions,"
                  f" {free} free slots before the report at {report[program]}, observer report"
                  f" at {end} (+{end - report[program]} cycles), {max(register.values()) + 1}"
                  " temporaries")
            body.append(f"      {{OBS_PROG_{program}, 1'b{int(reseed)}}}: begin")
            body.append("        unique case (pc_i)")
            body.extend(emit(program, ops, end, register, width))
            body.append("          default: instr_o = NOP;")
            body.append("        endcase")
            body.append("      end")
    header = [
        "// generated by rtl/dp/sid_dp_obs_gen.py, do not edit",
        "module sid_dp_obs_rom",
        "  import sid_pkg::*;",
        "  import sid_dp_pkg::*;",
        "(",
        "    input sid_dp_obs_prog_e prog_i,",
        "    input logic reseed_i,",
        "    input logic [OBS_PC_W-1:0] pc_i,",
        "    output sid_dp_instr_t instr_o",
        ");",
        "",
        "  // program registers read by the observer",
        "  localparam sid_dp_src_t H_IBETA = 7'd16;",
        "  localparam sid_dp_src_t H_IALPHA = 7'd18;",
        "",
        "  // observer temporaries",
    ]
    for index in range(registers):
        header.append(f"  localparam sid_dp_src_t O{index} = OBS_FIRST + 7'd{index};")
    header += ["", "  always_comb begin", "    instr_o = NOP;", "    unique case ({prog_i, reseed_i})"]
    footer = ["      default: instr_o = NOP;  // no fourth program", "    endcase", "  end", "",
              "endmodule", ""]
    out.write_text("\n".join(header + body + footer))


if __name__ == "__main__":
    main()
