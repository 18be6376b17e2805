#!/usr/bin/env bash
# Clock domain crossing check on each shipped build
#
# Usage: cdc.sh BUILD_DIR "-GNUM_PORTS=4 -GDDMTD_LOG2N=14 -GTS_FIFO_DEPTH=16" ...
# Each build is read and flattened by Yosys, which runs syn/cdc.ys and, once
# per clock, syn/cdc_source.ys and syn/cdc_sink.ys. Every crossing is listed with its kind, and
# any crossing of kind other, or a clock used as data outside the DDMTD
# samplers, fails the check.
set -uo pipefail
out=$1/cdc
shift
mkdir -p "$out"
export TMPDIR=/tmp
rc=0

# Check the register file Liberty of the PDK, which the Makefile names
regfile_lib=${REGFILE_LIB:-}
if [ ! -f "$regfile_lib" ]; then
  echo "cdc: register file Liberty '$regfile_lib' not found, set FLOW_HOME"
  exit 1
fi

for params in "$@"; do
  ports=$(echo "$params" | sed -n 's/.*-GNUM_PORTS=\([0-9]*\).*/\1/p')
  tag=$(echo "$params" | sed 's/-G//g; s/NUM_PORTS=/P/; s/DDMTD_LOG2N=/N/; s/TS_FIFO_DEPTH=/D/; s/ /_/g')
  echo "cdc: build $tag"

  # Build the script, one domain section per clock
  script=$out/$tag.ys
  {
    echo "read_liberty -lib $regfile_lib"
    echo "read_slang -f rtl/mto.f --top mto_top $(echo "$params" | sed 's/-G/-G /g')"
    echo "script syn/cdc.ys"
    domains="clk:rst hclk:hrst"
    if [ "$ports" -eq 1 ]; then
      domains="$domains rx_clk:rx_rst"
    else
      for ((p = 0; p < ports; p++)); do domains="$domains rx_clk_$p:rx_rst_$p"; done
    fi
    for d in $domains; do
      sed "s/CLOCK/${d%%:*}/g; s/RESET/${d##*:}/g" syn/cdc_source.ys
    done
    for d in $domains; do
      others=""
      mems=""
      for o in $domains; do
        [ "$o" = "$d" ] && continue
        others="$others @cone_${o%%:*}${others:+ %u}"
        mems="$mems @mem_cone_${o%%:*}${mems:+ %u}"
      done
      sed "s/CLOCK/${d%%:*}/g; s/OTHERS/$others/; s/MEMS/$mems/" syn/cdc_sink.ys
    done
    echo "log cdc: end"
    echo "select -assert-none @sampled @sampler_flop %d"
    for d in $domains; do echo "select -assert-none @bad_${d%%:*}"; done
  } > "$script"

  # Run Yosys and fold the bit lists into one line per register
  yosys -q -l "$out/$tag.log" "$script" > /dev/null 2>&1
  yrc=$?
  awk '/^cdc: end/ {exit}
       /^cdc: / {kind = $0; sub(/^cdc: /, "", kind); next}
       /^mto_top\// && kind != "" {name = $0; sub(/^mto_top\//, "", name); sub(/_[0-9]+$/, "", name);
         if (!seen[kind " " name]++) print kind " " name}' "$out/$tag.log" > "$out/$tag.txt"
  awk '{k = $1 " " $3; n[k]++} END {for (k in n) printf "cdc:   %-32s %d registers\n", k, n[k]}' \
    "$out/$tag.txt" | sort
  if [ "$yrc" -ne 0 ] || grep -q ' kind other ' "$out/$tag.txt"; then
    echo "cdc: build $tag FAILED, crossings of kind other or yosys error:"
    grep ' kind other ' "$out/$tag.txt"
    grep -E 'ERROR|Assertion failed' "$out/$tag.log" | head -5
    rc=1
  fi
done

[ "$rc" -eq 0 ] && echo "cdc: all builds passed" || echo "cdc: FAILED"
exit "$rc"
