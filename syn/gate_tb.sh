#!/bin/bash
# Reset testbench for a unit's netlist: syn/gate_tb.sh <netlist> <module> > tb_gates.sv
set -euo pipefail
[ $# -eq 2 ] || { echo "usage: syn/gate_tb.sh <netlist> <module>" >&2; exit 2; }
netlist=$1
top=$2

# Control outputs must be known once reset is released. Data outputs may stay unknown, because
# RAM read data and idle payload registers carry no reset.
control='valid|ready|irq|_inc$'
reset_cycles=16
check_cycles=32

ports=$(awk -v top="$top" '
  $1 == "module" { inside = ($2 ~ "^" top "[ (]?") }
  inside && $1 == "endmodule" { exit }
  inside && ($1 == "input" || $1 == "output") {
    sub(/;.*/, "")
    width = ($2 ~ /^\[/) ? $2 : ""
    print $1, $NF, width
  }' "$netlist")
[ -n "$ports" ] || { echo "no ports of $top in $netlist" >&2; exit 1; }
grep -q '^input i_clk $' <<< "$ports" || { echo "$top has no i_clk" >&2; exit 1; }
grep -q '^input i_rst_n $' <<< "$ports" || { echo "$top has no i_rst_n" >&2; exit 1; }

echo '`timescale 1ns / 10ps'
echo "module tb_gates;"
while read -r direction name width; do
  if [ "$direction" = input ]; then
    echo "  reg $width $name = 0;"
  else
    echo "  wire $width $name;"
  fi
done <<< "$ports"
echo "  integer cycle;"
echo "  integer unknown = 0;"
echo
echo "  $top dut ("
awk '{ printf "%s      .%s(%s)", (NR > 1 ? ",\n" : ""), $2, $2 } END { print "" }' <<< "$ports"
echo "  );"
echo
echo "  always #1.39 i_clk = !i_clk;"
echo
echo "  initial begin"
echo "    repeat ($reset_cycles) @(negedge i_clk);"
echo "    i_rst_n = 1;"
echo "    for (cycle = 0; cycle < $check_cycles; cycle = cycle + 1) begin"
echo "      @(negedge i_clk);"
while read -r direction name width; do
  if [ "$direction" = output ] && [[ "$name" =~ $control ]]; then
    echo "      if (^$name === 1'bx) begin"
    echo "        \$display(\"unknown $name, cycle %0d after reset\", cycle);"
    echo "        unknown = unknown + 1;"
    echo "      end"
  fi
done <<< "$ports"
echo "    end"
echo "    if (unknown == 0) \$display(\"GATES PASSED $top\");"
echo "    else \$display(\"GATES FAILED $top, %0d unknown control values\", unknown);"
echo "    \$finish;"
echo "  end"
echo "endmodule"
