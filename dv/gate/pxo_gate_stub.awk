# Unit stubs for the reset check of the glue of pxo_top
# Each stub takes the ports of a unit netlist, drives every output low and has a task that
# reports every unknown input to the testbench.

function emit_task(    index_) {
  print "  task check_inputs;"
  print "    begin"
  for (index_ = 1; index_ <= count; index_++) {
    printf "      pxo_top_gate_tb.check_stub_input(\"%s %s\", $isunknown(%s));\n", unit, inputs[index_], inputs[index_]
  }
  print "    end"
  print "  endtask"
  print "endmodule"
  print ""
}

FNR == 1 {
  header = 1
  count = 0
}

header && /^module / {
  unit = $2
  sub(/\(.*/, "", unit)
  print
  next
}

header && /^  input / {
  print
  name = $NF
  sub(/;$/, "", name)
  if (name != "clk") {
    inputs[++count] = name
  }
  next
}

header && /^  output / {
  print
  name = $NF
  sub(/;$/, "", name)
  print "  assign " name " = 0;"
  next
}

header && (/^  wire / || /^\/\*/ || /^$/) {
  next
}

header {
  emit_task()
  header = 0
  nextfile
}
