#!/usr/bin/env python3
"""Stuck-at fault coverage of the checked primitives under their own test vectors."""

import re
import sys

import numpy as np
from kyupy import logic, verilog
from kyupy.logic_sim import LogicSim4V
from kyupy.techlib import TechLib

TARGET = 90.0
PRIMITIVES = ["rsf_seqcmp_chk", "rsf_tsadd_chk"]

# The target is taken on the arithmetic alone. The mux scope is printed for
# reference and stays low, because faults on the functional leg of the
# operand multiplexer can never be seen while a vector is applied.
SCOPES = ["datapath", "mux"]

# Yosys gate cells as kyupy primitives
YOSYS_GATES = TechLib(r"""
$_BUF_  input(A)     output(Y) Y=BUF1(A)      ;
$_NOT_  input(A)     output(Y) Y=INV1(A)      ;
$_AND_  input(A,B)   output(Y) Y=AND2(A,B)    ;
$_NAND_ input(A,B)   output(Y) Y=NAND2(A,B)   ;
$_OR_   input(A,B)   output(Y) Y=OR2(A,B)     ;
$_NOR_  input(A,B)   output(Y) Y=NOR2(A,B)    ;
$_XOR_  input(A,B)   output(Y) Y=XOR2(A,B)    ;
$_XNOR_ input(A,B)   output(Y) Y=XNOR2(A,B)   ;
$_MUX_  input(A,B,S) output(Y) Y=MUX21(A,B,S) ;
""")

ROW = re.compile(r"^\s*\d+'d\d+\s*:\s*vector_row\s*=\s*\{([^}]*)\}\s*;", re.M)
FIELD = re.compile(r"^(\d+)'([hbd])([0-9a-fA-F_]+)$")


def read_vectors(rtl_path):
    rows = []
    for match in ROW.finditer(open(rtl_path).read()):
        row = []
        for text in match.group(1).split(","):
            field = FIELD.match(text.strip())
            if field is None:
                raise RuntimeError(f"{rtl_path}: cannot read vector field {text.strip()!r}")
            width, base, digits = field.groups()
            value = int(digits.replace("_", ""), {"h": 16, "b": 2, "d": 10}[base])
            row.append([(value >> bit) & 1 for bit in range(int(width))])
        rows.append(row)
    if not rows:
        raise RuntimeError(f"no test vectors found in {rtl_path}")
    return rows


def port_bits(circuit, port):
    bits = {}
    for loc, node in enumerate(circuit.io_nodes):
        if node.name == port:
            bits[0] = loc
        elif node.name.startswith(port + "["):
            bits[int(node.name[len(port) + 1 : -1])] = loc
    return [bits[bit] for bit in sorted(bits)]


def coverage(netlist_path, rtl_path):
    circuit = verilog.load(netlist_path, tlib=YOSYS_GATES)
    circuit.resolve_tlib_cells(YOSYS_GATES)
    circuit.eliminate_1to1_forks()
    vectors = read_vectors(rtl_path)
    width = len(vectors[0][0])
    row_width = sum(len(field) for field in vectors[0])

    # operand ports, either cut behind the multiplexer or at the vector table
    patterns = np.full((len(circuit.s_nodes), len(vectors)), logic.UNKNOWN, dtype=np.uint8)
    if port_bits(circuit, "test_active"):
        patterns[port_bits(circuit, "test_active")] = logic.ONE
        row = port_bits(circuit, "vector_row")
        if len(row) != row_width:
            raise RuntimeError(f"{netlist_path}: vector_row does not match the table width")
        operand_locs = row[row_width - width :] + row[row_width - 2 * width : row_width - width]
    else:
        operand_locs = port_bits(circuit, "operand_a") + port_bits(circuit, "operand_b")

    outputs = [node for node in circuit.io_nodes if len(node.ins) > 0]
    ports = list(dict.fromkeys(node.name.split("[")[0] for node in outputs))
    output_locs = [loc for port in ports for loc in port_bits(circuit, port)]
    expect = np.zeros((len(output_locs), len(vectors)), dtype=np.uint8)
    for index, (operand_a, operand_b, *fields) in enumerate(vectors):
        patterns[operand_locs, index] = np.array(operand_a + operand_b) * logic.ONE
        expect[:, index] = np.concatenate(fields) * logic.ONE

    # The functional operands stay X, so a fault seen only through them is
    # never counted. The good circuit must reproduce the table exactly.
    simulator = LogicSim4V(circuit, sims=len(vectors))
    good = simulator.simulate(patterns.copy())[output_locs]
    if not np.array_equal(good, expect):
        raise RuntimeError(f"{netlist_path}: good circuit disagrees with the vector table")

    # every stem and fanout branch in the output cone, both polarities
    cone = set(circuit.fanin(outputs))
    sites = [line.index for line in circuit.lines if line.reader in cone]
    if not sites:
        raise RuntimeError(f"{netlist_path}: no fault sites in the output cone")
    if not set(sites) <= set(simulator.ops[:, 1]):
        raise RuntimeError(f"{netlist_path}: some fault sites have no simulation op")
    detected = 0
    for line in sites:
        for model in (0, 1):
            faulty = simulator.simulate(patterns.copy(), fault_line=line, fault_model=model)
            faulty = faulty[output_locs]
            detected += bool(np.any((faulty != good) & (faulty != logic.UNKNOWN)))
    return 2 * len(sites), detected


def main():
    results = {}
    print(f"{'primitive':<16} {'scope':<9} {'faults':>7} {'detected':>9} {'coverage %':>11}")
    for scope in SCOPES:
        total_faults = total_detected = 0
        for name in PRIMITIVES:
            faults, detected = coverage(f"build/faultsim/{name}_{scope}.v", f"rtl/lib/{name}.v")
            total_faults += faults
            total_detected += detected
            print(f"{name:<16} {scope:<9} {faults:>7} {detected:>9} {100.0 * detected / faults:>11.1f}")
        results[scope] = 100.0 * total_detected / total_faults
        print(f"{'total':<16} {scope:<9} {total_faults:>7} {total_detected:>9} {results[scope]:>11.1f}")

    total = results["datapath"]
    if total < TARGET:
        print(f"TARGET faultsim MISSED {total:.1f}%")
        return 1
    print("TARGET faultsim MET")
    return 0


if __name__ == "__main__":
    sys.exit(main())
