#!/bin/bash
# Compares the model's reassembled TCP streams with tshark's stream following on traces whose overlaps agree
# usage: check_tshark.sh [BUILD_DIR]
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
build=${1:-$root/build/verif/tshark}
cases=$here/cases
mkdir -p "$build"

vltstd=$(verilator --getenv VERILATOR_ROOT)/include/vltstd
gcc -O2 -I"$root/dv/model" -I"$root/include" -I"$vltstd" -o "$build/model_selftest" \
  "$root/dv/model/model_selftest.c" "$root/dv/model/mly_model.c" "$root/dv/model/mly_pcap.c" \
  "$root/dv/model/mly_hash_adapter.c" "$root/dv/model/mly_hash.c" || exit 1

status=0
checked=0
for trace in tcp_inorder tcp_retrans tcp_v6_vlan tcp_reorder tcp_reorder_wrap pickup rst tcp_overlap; do
  rm -f "$build/$trace".*.bin
  "$build/model_selftest" "$cases" "$trace" "$build" > "$build/$trace.log" || { echo "FAIL $trace: model self-test"; status=1; }
  for n in $(tshark -r "$cases/$trace.pcap" -T fields -e tcp.stream 2>/dev/null | sort -nu); do
    tshark -r "$cases/$trace.pcap" -q -z "follow,tcp,raw,$n" 2>/dev/null > "$build/$trace.$n.follow"
    # Node 0 lines start in column 0, node 1 lines with a tab
    awk '/^[0-9a-f]+$/' "$build/$trace.$n.follow" | xxd -r -p > "$build/$trace.$n.t0"
    awk '/^\t[0-9a-f]+$/ { sub(/^\t/, ""); print }' "$build/$trace.$n.follow" | xxd -r -p > "$build/$trace.$n.t1"
    for dir in 0 1; do
      model="$build/$trace.$n.d$dir.bin"
      [ -f "$model" ] || : > "$model"
      if cmp -s "$model" "$build/$trace.$n.t$dir"; then
        checked=$((checked + 1))
      else
        echo "FAIL $trace stream $n dir $dir: model $(stat -c %s "$model") bytes, tshark $(stat -c %s "$build/$trace.$n.t$dir")"
        status=1
      fi
    done
  done
done
echo "$checked stream directions agree with tshark"
[ $status -eq 0 ] && [ $checked -gt 0 ] && echo "TSHARK CHECK PASSED"
exit $status
