# Unit stubs for the reset check of the glue of pxo_top
# Each stub of a module named in units takes the module's ports, drives every output low and
# has a task that reports every unknown input to the testbench.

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

BEGIN {
  split(units, names, " ")
  for (index_ in names) {
    wanted[names[index_]] = 1
  }
}

/^module / {
  unit = $2
  sub(/\(.*/, "", unit)
  header = (unit in wanted)
  count = 0
  port_list = !/\);$/
  if (header) {
    print
  }
  next
}

!header {
  next
}

port_list {
  print
  port_list = !/\);$/
  next
}

/^  input / {
  print
  name = $NF
  sub(/;$/, "", name)
  if (name != "clk") {
    inputs[++count] = name
  }
  next
}

/^  output / {
  print
  name = $NF
  sub(/;$/, "", name)
  print "  assign " name " = 0;"
  next
}

/^  wire / || /^$/ {
  next
}

{
  emit_task()
  header = 0
}
