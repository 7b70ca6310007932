# Veldt-TLB

VT_ROOT := $(CURDIR)
export VT_ROOT
BUILD ?= build
export BUILD
SHELL := /bin/bash
PYTHON ?= python3
UNITS ?=
IDS ?=

# Test targets of make test and CI, one per block or unit testbench
TESTS := test-model test-arr test-ptw test-top test-top-variants dedup-compare test-spike test-sda-tgt test-sda-ini test-sda test-sys

# Every Verilator build compiles through ccache when it is installed. The
# cache sits in the build folder, and mutant copies share it.
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
OBJCACHE ?= $(if $(shell command -v ccache),ccache)
export CCACHE_DIR OBJCACHE

.DEFAULT_GOAL := help

include $(wildcard dv/unit/*/*.mk)
include $(wildcard dv/sda/unit/*.mk)
include dv/model/model.mk
include dv/top.mk
include dv/sda/sda.mk
include dv/sys/sys.mk
include dv/coverage/coverage.mk
include dv/formal/formal.mk
include dv/spike/spike.mk
include dv/murphi/model.mk
include syn/syn.mk
include dv/gl/gl.mk

.PHONY: help lint test test-build elab mutants mutants-draw

help:
	@echo "make lint          Verilator -Wall and slang on the four builds, checkers included"
	@echo "make test          $(TESTS)"
	@echo "make test-build    build the binaries of make test and run nothing"
	@echo "make test-sda      shootdown agent top-level tests, three builds (SDA_TESTS=\"<tests>\")"
	@echo "make test-sys      system test: shootdown agents in front of TLBs, builds of two and four nodes (SYS_TESTS=\"<tests>\")"
	@echo "make elab          Yosys elaboration: no latch, loop, undriven or multiply driven net"
	@echo "make mutants       run the dv/mutants.tsv rows of UNITS=\"<units>\" (or only IDS=\"<ids>\") against their tests or eqy proofs"
	@echo "make mutants-draw  append 30 newly drawn rows to dv/mutants.tsv, or three from each of FILES=\"<modules>\""
	@echo "make mutants-eqy   only the eqy proofs of the mutants that no port can show (EQY_MUTANTS=\"<ids>\"), which make mutants also runs"
	@echo "make coverage      line, branch and cover-point coverage of the TLB and agent tests"
	@echo "make formal        SymbiYosys proofs of the units at small sizes"
	@echo "make model         Murphi models of the fence, fill and sweep protocol and of the shootdown agent (not in CI)"
	@echo "make model-sda     the shootdown agent model runs alone (not in CI)"
	@echo "make synth         ASAP7 synthesis and slow-corner timing (not in CI)"
	@echo "make synth-units   ASAP7 synthesis of every unit alone at full size (not in CI)"
	@echo "make pnr           ASAP7 layout of PNR_UNITS=\"<units>\" at their layout sizes (not in CI)"
	@echo "make gl-test       one top-level test on the synthesized netlist (GL_TEST, GL_SEED; default random 21), Verilator (not in CI)"
	@echo "make gl-reset      netlist from unknown state in Icarus: control outputs known after reset (not in CI)"

lint:
	@bash scripts/lint.sh

test:
	@MAKE="$(MAKE)" bash scripts/run_tests.sh $(TESTS)

test-build:
	@MAKE="$(MAKE)" bash scripts/run_tests.sh --build-only $(TESTS)

elab:
	@bash scripts/elab.sh

mutants:
	@$(PYTHON) scripts/mutants.py run --units "$(UNITS)" --ids "$(IDS)"

mutants-draw:
	@$(PYTHON) scripts/mutants.py draw --files "$(FILES)"
