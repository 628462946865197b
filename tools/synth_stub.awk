# =============================================================================
# synth_stub.awk : Liberty cell of the port budgets of a budgeted box
# =============================================================================

# Reads the port declarations of one module of a netlist. Arguments: cell=,
# library=, clock= (the clock pin), load= (fF), setup= (ps before the edge
# at which an input is due), delay= (ps after the edge at which an output is
# valid) and slew= (ps at every output). Every pin is timed like a register
# pin, so that OpenSTA takes the budgets from arcs rather than from one
# constraint a pin. The minimum delay of 0 goes into a second library, which
# the hold check reads.

# =============================================================================
# Ports
# =============================================================================
$1 ~ /^(input|output|inout)$/ {
  line = $0; sub(/;.*$/, "", line); n = split(line, word, /[ \t]+/)
  first = (word[1] == "") ? 2 : 1
  dir = word[first]
  if (word[first + 1] ~ /^\[/) { range = word[first + 1]; name = word[first + 2] } else { range = ""; name = word[first + 1] }
  count++; pin_dir[count] = dir; pin_name[count] = name; pin_range[count] = range; pin_type[count] = ""
  if (range != "") { gsub(/[\[\]]/, "", range); split(range, bound, ":"); types[bound[1] "_" bound[2]] = 1; pin_type[count] = bound[1] "_" bound[2] }
}

# =============================================================================
# Library
# =============================================================================
function scalar(group, value) {
  printf "        %s (scalar) {\n          values (\"%s\");\n        }\n", group, value
}

function arcs(dir, name) {
  if (name == clock) {
    printf "      clock : true;\n"
    return
  }
  if (dir == "input") {
    printf "      timing () {\n        related_pin : \"%s\";\n        timing_type : setup_rising;\n", clock
    scalar("rise_constraint", setup); scalar("fall_constraint", setup)
    printf "      }\n"
    printf "      timing () {\n        related_pin : \"%s\";\n        timing_type : hold_rising;\n", clock
    scalar("rise_constraint", 0); scalar("fall_constraint", 0)
    printf "      }\n"
  } else {
    printf "      timing () {\n        related_pin : \"%s\";\n        timing_type : rising_edge;\n", clock
    scalar("cell_rise", delay); scalar("cell_fall", delay)
    scalar("rise_transition", slew); scalar("fall_transition", slew)
    printf "      }\n"
  }
}

END {
  if (count == 0) exit 1
  printf "library (%s) {\n  delay_model : table_lookup;\n  time_unit : \"1ps\";\n  voltage_unit : \"1V\";\n  current_unit : \"1mA\";\n", library
  printf "  pulling_resistance_unit : \"1kohm\";\n  leakage_power_unit : \"1nW\";\n  capacitive_load_unit (1, ff);\n"
  printf "  nom_process : 1.0;\n  nom_temperature : 25.0;\n  nom_voltage : 0.7;\n"
  for (t in types) { split(t, b, "_"); width = (b[1] > b[2]) ? b[1] - b[2] + 1 : b[2] - b[1] + 1
    printf "  type (bus_%s) {\n    base_type : array;\n    data_type : bit;\n    bit_width : %d;\n    bit_from : %s;\n    bit_to : %s;\n    downto : %s;\n  }\n", t, width, b[1], b[2], (b[1] >= b[2]) ? "true" : "false" }
  printf "  cell (%s) {\n    area : 0;\n", cell
  for (i = 1; i <= count; i++) {
    if (pin_type[i] != "") printf "    bus (%s) {\n      bus_type : bus_%s;\n", pin_name[i], pin_type[i]
    else printf "    pin (%s) {\n", pin_name[i]
    printf "      direction : %s;\n      capacitance : %s;\n", pin_dir[i], load
    arcs(pin_dir[i], pin_name[i])
    printf "    }\n"
  }
  printf "  }\n}\n"
}
