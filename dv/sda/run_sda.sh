#!/usr/bin/env bash
# Run the shootdown agent tests of the list for the given builds
# usage: run_sda.sh <build dir> <build[,build]> <list> [test ...]
TOP_BIN=Vtb_sda exec bash "$(dirname "$0")/../tests/run_top.sh" "$@"
