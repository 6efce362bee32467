# One inverter on the D input of every stored record bit, selected by fault_sel (1 to 201), so a
# free single-bit upset can land in any word of the record in any cycle. The widths follow the
# record layout at the formal bench's TAG_W of 2.
yosys flatten
yosys dffunmap -ce-only
set value 1
foreach {word width} {
  rec_req_q 39 rec_req_check_q 8 rec_wdata_q 64 rec_wdata_check_q 8
  rec_rdata_q 64 rec_rdata_check_q 8 rec_rsp_q 2 rec_rsp_check_q 8
} {
  for {set bit 0} {$bit < $width} {incr bit} {
    yosys mutate -mode inv -module cw_gate_formal -cell "\$driver\$u_gate.g_record.u_rec.$word" \
        -port D -portbit $bit -ctrl fault_sel 8 $value
    incr value
  }
}
