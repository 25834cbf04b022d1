#!/bin/sh
# Tools of the CI run

# System commands, open tools and solvers, then the simulator and synthesis
tools="make g++ git flock timeout xargs awk python3 verilator verilator_coverage slang yosys yosys-abc sby eqy
  yices-smt2 bitwuzla poppy gatesyn"

# Name every tool that is not on PATH
echo "tools: looking for $(echo $tools | wc -w) tools on PATH"
missing=
for tool in $tools; do
  command -v "$tool" >/dev/null 2>&1 || missing="$missing $tool"
done
if [ -n "$missing" ]; then
  echo "tools: fail: not on PATH:$missing"
  exit 1
fi
echo "tools: all found"
