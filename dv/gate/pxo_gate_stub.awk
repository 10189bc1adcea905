# Unit stubs for the reset check of the glue of pxo_top
# The first file is the glue netlist, whose unit instances can carry parameters. Each stub of a
# module named in units takes the module's ports from the other files, declares those
# parameters, drives every output low and has a task that reports every unknown input to the
# testbench.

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

function emit_parameters(    index_) {
  for (index_ = 1; index_ <= parameter_count[unit]; index_++) {
    print "  parameter " parameters[unit, index_] " = 0;"
  }
}

BEGIN {
  split(units, names, " ")
  for (index_ in names) {
    wanted[names[index_]] = 1
  }
}

# Collect the parameters of the unit instances in the glue netlist
FNR == NR {
  if (/^  pxo_[a-z_]+ #\($/) {
    instance_of = $1
  } else if (instance_of != "" && /^    \.[A-Za-z_0-9]+\(/) {
    name = $1
    sub(/^\./, "", name)
    sub(/\(.*/, "", name)
    parameters[instance_of, ++parameter_count[instance_of]] = name
  } else if (/^  \) /) {
    instance_of = ""
  }
  next
}

/^module / {
  unit = $2
  sub(/\(.*/, "", unit)
  header = (unit in wanted)
  count = 0
  port_list = !/\);$/
  if (header) {
    print
    if (!port_list) {
      emit_parameters()
    }
  }
  next
}

!header {
  next
}

port_list {
  print
  port_list = !/\);$/
  if (!port_list) {
    emit_parameters()
  }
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
