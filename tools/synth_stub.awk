# =============================================================================
# synth_stub.awk : Liberty cell of the pins of a module, for a budgeted box
# =============================================================================

# Reads the port declarations of one module of a netlist (cell=, load= in fF).
# The cell has no arcs, and every pin takes the same load.
$1 ~ /^(input|output|inout)$/ {
  line = $0; sub(/;.*$/, "", line); n = split(line, word, /[ \t]+/)
  first = (word[1] == "") ? 2 : 1
  dir = word[first]
  if (word[first + 1] ~ /^\[/) { range = word[first + 1]; name = word[first + 2] } else { range = ""; name = word[first + 1] }
  count++; pin_dir[count] = dir; pin_name[count] = name; pin_range[count] = range
  if (range != "") { gsub(/[\[\]]/, "", range); split(range, bound, ":"); types[bound[1] "_" bound[2]] = 1; pin_type[count] = bound[1] "_" bound[2] }
}
END {
  printf "library (%s_pins) {\n  delay_model : table_lookup;\n  time_unit : \"1ps\";\n  voltage_unit : \"1V\";\n  current_unit : \"1mA\";\n", cell
  printf "  pulling_resistance_unit : \"1kohm\";\n  leakage_power_unit : \"1nW\";\n  capacitive_load_unit (1, ff);\n"
  printf "  nom_process : 1.0;\n  nom_temperature : 25.0;\n  nom_voltage : 0.7;\n"
  for (t in types) { split(t, b, "_"); width = (b[1] > b[2]) ? b[1] - b[2] + 1 : b[2] - b[1] + 1
    printf "  type (bus_%s) {\n    base_type : array;\n    data_type : bit;\n    bit_width : %d;\n    bit_from : %s;\n    bit_to : %s;\n    downto : %s;\n  }\n", t, width, b[1], b[2], (b[1] >= b[2]) ? "true" : "false" }
  printf "  cell (%s) {\n    area : 0;\n", cell
  for (i = 1; i <= count; i++) {
    if (pin_type[i] != "") printf "    bus (%s) {\n      bus_type : bus_%s;\n      direction : %s;\n      capacitance : %s;\n    }\n", pin_name[i], pin_type[i], pin_dir[i], load
    else printf "    pin (%s) {\n      direction : %s;\n      capacitance : %s;\n    }\n", pin_name[i], pin_dir[i], load
  }
  printf "  }\n}\n"
}
