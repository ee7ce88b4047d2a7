# Tool commands

# Lint
VERILATOR ?= verilator
VERILATOR_LINT = $(VERILATOR) --lint-only -Wall
SLANG ?= slang
SLANG_LINT = $(SLANG) --quiet --timescale 1ns/1ps

# Simulation through cocotb, or a plain SystemVerilog testbench
SIM = tools/sim.sh

# Synthesis lint with the chip rules
ELAB = tools/elab.sh

# Versions of every tool
TOOL_VERSIONS = tools/versions.sh
