#!/usr/bin/env python3
"""Checks that the register pairs compared by the datapath checks stay apart in a netlist."""
import math
import re
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent


# PACKAGE WIDTHS
def package_widths():
    values = {"clog2": lambda x: max(0, math.ceil(math.log2(x)))}
    for name in ("rtl/pkg/lh_pkg.sv", "rtl/of/lh_of_pkg.sv"):
        text = re.sub(r"//.*", "", (ROOT / name).read_text())
        for match in re.finditer(r"localparam\s+(?:int\s+unsigned\s+|int\s+)?(\w+)\s*=\s*([^;]+);",
                                 text):
            expr = match.group(2).replace("$clog2", "clog2")
            try:
                values[match.group(1)] = int(eval(expr, {"__builtins__": {}}, values))
            except Exception:
                pass
    return values


# NETLIST
def read_flops(path):
    """Returns {module: {register: set of bits}} for every flop in the netlist."""
    modules = defaultdict(lambda: defaultdict(set))
    module = None
    cell = re.compile(r"\s+sg13g2_s?df\w+\s+\\?(\S+)\s*\(")
    with open(path) as netlist:
        for line in netlist:
            if line.startswith("module "):
                module = line.split()[1].split("(")[0].lstrip("\\")
                modules[module]
                continue
            if line.startswith("endmodule"):
                module = None
                continue
            if module is None:
                continue
            found = cell.match(line)
            if not found:
                continue
            name = found.group(1).split("$")[0]
            bit = re.match(r"(.*)\[(\d+)\]$", name)
            if bit:
                modules[module][bit.group(1)].add(int(bit.group(2)))
            else:
                modules[module][name].add(0)
    return modules


def find_module(modules, unit, instance=None):
    """The module of a kept unit (lh_of), or of a kept instance inside it (u_peak_dup)."""
    for name in modules:
        base, _, path = name.partition("$")
        if instance is None and base == unit:
            return name
        if instance is not None and path.endswith(f".{instance}") and f"u_{unit[3:]}." in path:
            return name
    return None


# PAIRS
def field(register, low, width):
    return (register, range(low, low + width))


def of_pairs(w):
    """Register pairs of lh_of, each side a register name or (register, bit range)."""
    hdr = 3 * w["HdrFieldW"] + w["NormW"]
    sumx, ex = w["SumxW"], w["ExpW"]
    dup = sumx + hdr + ex
    ctx = dup + 2 + sumx + hdr + ex + w["PassIdW"]
    product = [(f"u_product.{a}", f"u_product.{b}") for a, b in [
        ("x_re_q", "xc_re_q"), ("x_im_q", "xc_im_q"), ("h_re_q", "hc_re_q"),
        ("h_im_q", "hc_im_q"), ("inv_j1_q", "inv_jc1_q"), ("inv_j2_q", "inv_jc2_q"),
        ("inv_j3_q", "inv_jc3_q"), ("pr_rr_q", "prc_rr_q"), ("pr_ii_q", "prc_ii_q"),
        ("pr_ri_q", "prc_ri_q"), ("pr_ir_q", "prc_ir_q"), ("xh_re_q", "xhc_re_q"),
        ("xh_im_q", "xhc_im_q"), ("mag2_q", "mag2c_q"), ("term_lo_q", "term_c_lo_q"),
        ("term_hi_q", "term_c_hi_q"), ("weighted_q", "weighted_c_q"), ("acc_q", "acc_c_q"),
        ("hdr_q", "hdr_c_q"), ("last5_q", "last5_c_q"), ("buf5_q", "buf5_c_q")]]
    squares = [[(f"u_product.sq_{p}_{h}_q", f"u_product.sqc_{p}_{h}_q")
                for p in ("re", "im") for h in ("hh", "hl", "ll")]]
    context = []
    for entry in range(2):
        base = entry * ctx
        context += [
            (field("u_product.ctx_o", base + dup + 2, sumx), field("u_product.ctx_o", base, sumx)),
            (field("u_product.ctx_o", base + dup + 2 + sumx, hdr),
             field("u_product.ctx_o", base + sumx, hdr)),
            (field("u_product.ctx_o", base + dup + 2 + sumx + hdr, ex),
             field("u_product.ctx_o", base + sumx + hdr, ex))]
    copies = [(f"u_refine.yc_{p}2_q[0]", f"u_refine.yc_{p}2_q[{j}]")
              for p in ("re", "im") for j in range(1, w["NumCand"] + 1)]
    rest = [("u_refine.twice1_q", "u_refine.dup_twice1_q"),
            ("u_check.neighbours_q", "u_check.neighbours_dup_q")]
    control = [(f"u_product.v{k}_q", field("u_product.check_valid_q", k - 1, 1)) for k in range(1, 6)]
    control += [(f"u_refine.v{k}_q", field("u_refine.dup_valid_q", k - 1, 1)) for k in range(1, 5)]
    # The buffer select drives the refinement's rd_buf_o alone, and the flow names its flop
    # after that port.
    control += [("u_refine.bin_q", "u_refine.dup_bin_q"), ("u_refine.rd_buf_o", "u_refine.dup_rd_buf_q")]
    results = [(f"u_check.u_result.{r}", f"u_check.u_result_dup.{r}") for r in (
        "best_sum_q", "amp_exact_q", "amp_q", "mul_acc_q", "mul_cand_q", "mul_plier_q",
        "wide_sumx_q", "wide_norm_q", "int_q")]
    return [[product], squares, [context], [copies], [rest], [control], [results]]


def ring_pairs(w):
    lanes = 4 * w["SampleW"]
    sample = w["SampleW"]
    tags = [(field(f"u_win.{stage}_tag_q", 0, sample), f"u_win.{stage}_check_q")
            for stage in ("sent", "ret", "code", "data")]
    rest = [("u_pre.acc_q", "u_pre.check_acc_q"), ("u_win.baseline_q", "u_win.check_base_q"),
            (field("u_win.word_q", 0, lanes), "u_win.check_lane_n_q")]
    stat = w["PassIdW"] + sample + 2  # id, baseline, sat and uncorr of the status
    # A flop that drives an output of u_win unchanged takes the name of that output, so the
    # uncorrectable flag of a word is u_win.unc_o and the status fields above check_fail are
    # u_win.stat_o.
    side = [(field("u_win.word_q", lanes, 1), "u_win.check_sat_n_q"),
            ("u_win.unc_o", "u_win.check_unc_n_q"),
            ("u_win.sat_seen_q", "u_win.check_sat_seen_n_q"),
            ("u_win.unc_seen_q", "u_win.check_unc_seen_n_q"),
            (field("u_win.stat_o", 1, stat), "u_win.stat_check_q")]
    return [[tags + rest + side]]


def side_bits(flops, side):
    register, bits = side if isinstance(side, tuple) else (side, None)
    present = flops.get(register)
    if present is None:
        return register, None
    if bits is None:
        return register, len(present)
    label = f"{register}[{bits.start + len(bits) - 1}:{bits.start}]"
    return label, len(present & set(bits))


def check_pairs(flops, groups, where):
    """Each group lists alternatives. The first alternative with a register in the netlist is checked."""
    lost, kept = [], 0
    for alternatives in groups:
        chosen = next((pairs for pairs in alternatives
                       if any(side_bits(flops, side)[1] for pair in pairs for side in pair)),
                      alternatives[0])
        for a, b in chosen:
            name_a, count_a = side_bits(flops, a)
            name_b, count_b = side_bits(flops, b)
            if not count_a or not count_b:
                missing = name_a if not count_a else name_b
                lost.append(f"{where}: {name_a} / {name_b}: {missing} has no flop")
            elif count_a != count_b:
                lost.append(f"{where}: {name_a} / {name_b}: {count_a} and {count_b} flops")
            else:
                kept += 1
    return lost, kept


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: pair_check.py NETLIST")
    modules = read_flops(sys.argv[1])
    widths = package_widths()
    lost = []
    kept = 0

    # FILTER AND RING
    for unit, pairs in (("lh_of", of_pairs), ("lh_ring", ring_pairs)):
        module = find_module(modules, unit)
        if module is None:
            lost.append(f"{unit}: no module in the netlist")
        else:
            result, count = check_pairs(modules[module], pairs(widths), unit)
            lost += result
            kept += count

    # PEAK SEARCHES
    if find_module(modules, "lh_of") is not None:
        peaks = [find_module(modules, "lh_of", name) for name in ("u_peak", "u_peak_dup")]
        if None in peaks:
            lost.append("lh_of: u_peak / u_peak_dup: a peak search is not a module of its own")
        else:
            counts = [sum(len(bits) for bits in modules[peak].values()) for peak in peaks]
            if counts[0] == 0 or counts[0] != counts[1]:
                lost.append(f"lh_of: u_peak / u_peak_dup: {counts[0]} and {counts[1]} flops")
            else:
                kept += 1

    # VOTED COPIES
    voted = defaultdict(dict)
    for name, registers in modules.items():
        copy = re.match(r"lh_tmr_copy\$\w+\.u_top\.(?:g_class\.)?u_(\w+?)\.(.*)\.g_copy\[(\d)\]\.u_copy$",
                        name)
        if copy:
            voted[(copy.group(1), copy.group(2))][copy.group(3)] = sum(map(len, registers.values()))
    for unit in ("out", "sched", "cstore"):
        groups = {key: copies for key, copies in voted.items() if key[0] == unit}
        if not groups:
            lost.append(f"lh_{unit}: no voted register in the netlist")
        for (_, register), copies in sorted(groups.items()):
            counts = [copies.get(str(index), 0) for index in range(3)]
            if counts[0] == 0 or len(set(counts)) != 1:
                lost.append(f"lh_{unit}: {register}: copies with {counts} flops")
            else:
                kept += 2

    for line in lost:
        print(f"pairs: lost {line}")
    if lost:
        sys.exit(f"pairs: {len(lost)} pairs lost, {kept} kept")
    print(f"pairs: {kept} compared pairs kept as separate flops of equal width")


if __name__ == "__main__":
    main()
