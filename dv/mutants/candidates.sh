#!/bin/bash
# Candidate lines for mutants: logic lines of the simulated RTL, one per line as
# file:line<TAB>control|data<TAB>text, comments stripped.
# Left out: checkers (*_chk.sv), packages (*_pkg*.sv), ASAP7 macro maps (*_asap7.sv, synthesis
# only), declarations, enum members, loop headers, port connections, reset branches, assertions and the receive
# descriptor's len field (dw_data_o.len in km_buf_rxw.sv, being removed).
set -euo pipefail
cd "$(dirname "$0")/../.."
find rtl -name '*.sv' ! -name '*_chk.sv' ! -name '*_pkg*.sv' ! -name '*_asap7.sv' | sort |
while read -r f; do
  awk -v file="$f" '
    function count(s, re,   n) { n = 0; while (match(s, re)) { n++; s = substr(s, RSTART + RLENGTH) } return n }
    {
      t = $0
      if (incomment) { if (sub(/.*\*\//, "", t)) incomment = 0; else next }
      gsub(/\/\*.*\*\//, "", t)
      if (sub(/\/\*.*/, "", t)) incomment = 1
      sub(/\/\/.*/, "", t)
      gsub(/^[ \t]+|[ \t]+$/, "", t)
      if (t == "") next
      opens = count(t, "(^|[^a-z_])begin([^a-z_0-9]|$)")
      closes = count(t, "(^|[^a-z_])end([^a-z_0-9]|$)")
      skip = inreset
      if (t ~ /^if \(!rst_n[a-z_0-9]*\)/) { skip = 1; if (opens > 0 && !inreset) { inreset = 1; rdepth = depth } }
      depth += opens - closes
      if (inreset && depth <= rdepth && closes > 0) { inreset = 0; skip = 1 }
      if (skip) next
      if (t ~ /^(module|endmodule|input|output|inout|parameter|localparam|logic|wire|reg|bit|int|integer|typedef|import|genvar|function|endfunction|task|endtask|generate|endgenerate|`)/) next
      if (t ~ /^[.)]/) next
      if (t ~ /^[A-Z][A-Z_0-9]* *=.*,$/) next
      if (t ~ /^for \(/) next
      if (t ~ /assert|assume|cover|\$display|\$error|\$fatal|\$info|\$warning/) next
      if (t !~ /=|^(if|else if|end else if|case|unique case|priority case) \(|\?/) next
      if (t ~ /^[a-z_][a-z_0-9:]* [a-z_][a-z_0-9]*( \[.*\])?( =.*)?;$/ && t !~ /^(if|else|assign|return)/) next
      if (file ~ /km_buf_rxw\.sv$/ && t ~ /\.len = /) next
      lhs = t; sub(/(<=|=).*/, "", lhs); sub(/^assign /, "", lhs)
      ctl = 0
      if (t ~ /^(if|else if|end else if|case|unique case|priority case|for) \(|==|!=|>=|&&|\|\||[^<]<[^<=]|[^>=]>[^>=]|\?/) ctl = 1
      if (lhs ~ /(^|[_.])(st|state|vld|valid|rdy|ready|en|ena|enable|cnt|count|req|ack|gnt|grant|busy|full|empty|pop|push|load|start|done|sel|hit|pend|wait|wen|ren|we|take|issue|only|stall|flush|drop|err|ok|last|first|eop|sop|idle|ptr|wptr|rptr|go|armed|active|lock|kill|abort|fire|due|hold|keep|live)([_.\[ ]|$)/) ctl = 1
      printf "%s:%d\t%s\t%s\n", file, NR, (ctl ? "control" : "data"), t
    }' "$f"
done
