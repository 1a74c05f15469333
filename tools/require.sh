#!/usr/bin/env bash
# Fail when a tool that the checks need is missing
status=0
for tool in verilator verilator_coverage slang verible-verilog-format eqy yosys yosys-abc yosys-smtbmc yices-smt2 sby gatesyn poppy; do
  if ! command -v "$tool" > /dev/null 2>&1; then
    echo "missing tool: $tool"
    status=1
  fi
done
exit $status
