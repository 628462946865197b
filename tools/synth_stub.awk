# =============================================================================
# synth_stub.awk : Liberty cell of the port times of a budgeted box
# =============================================================================

# Reads the port declarations of one module of a netlist. Arguments: cell=,
# library=, clock= (the clock pin), bound= (max or min), period= (ps),
# input_share= and output_share= (the part of the period outside an input and
# an output in the run of the box), load= (fF), slew= (ps at every output) and times= (the port times that
# sta_ports.tcl wrote in the run of the box, or empty). Register sides are
# timed like register pins and paths from port to port as combinational
# arcs, so that OpenSTA takes the times from arcs rather than from one
# constraint a pin.
#
# A measured input is due at its setup required time and held until its hold
# required time, and a measured output is valid at its latest arrival in the
# max library and at its earliest in the min library. An output on a path
# from input ports has one combinational arc for each path line of the times,
# from the input bits that it lists, with the longest delay in the max library
# and the shortest in the min library. A port with neither has no arcs. Without
# times every pin keeps the budget: an input is due 1 - input_share of the
# period before the edge with a hold time of 0, and an output is valid
# 1 - output_share of the period after the edge, or at once in the min
# library.

BEGIN {
  input_budget = (1 - input_share) * period
  output_budget = (1 - output_share) * period
  if (times != "") {
    while ((getline entry < times) > 0) {
      split(entry, field, " ")
      if (field[2] == "path") {
        paths[field[1]]++; k = paths[field[1]]
        path_bits[field[1], k] = field[6]; path_max[field[1], k] = field[4]; path_min[field[1], k] = field[5]
        n = split(field[6], source, ",")
        for (i = 1; i <= n; i++) through[source[i]] = 1
        through[field[1]] = 1
      } else if (field[3] == "measured") {
        kind[field[1]] = field[2]; first[field[1]] = field[4]; second[field[1]] = field[5]
      }
    }
    close(times)
  }
}

# =============================================================================
# Ports
# =============================================================================
$1 ~ /^(input|output|inout)$/ {
  line = $0; sub(/;.*$/, "", line); n = split(line, word, /[ \t]+/)
  start = (word[1] == "") ? 2 : 1
  dir = word[start]
  if (word[start + 1] ~ /^\[/) { range = word[start + 1]; name = word[start + 2] } else { range = ""; name = word[start + 1] }
  count++; pin_dir[count] = dir; pin_name[count] = name; pin_type[count] = ""
  if (range != "") {
    gsub(/[\[\]]/, "", range); split(range, bound_of, ":")
    types[bound_of[1] "_" bound_of[2]] = 1; pin_type[count] = bound_of[1] "_" bound_of[2]
    pin_high[count] = bound_of[1]; pin_low[count] = bound_of[2]
  }
}

# =============================================================================
# Library
# =============================================================================
function scalar(group, value) {
  printf "        %s (scalar) {\n          values (\"%s\");\n        }\n", group, value
}

function constraint(type, value) {
  printf "      timing () {\n        related_pin : \"%s\";\n        timing_type : %s;\n", clock, type
  scalar("rise_constraint", value); scalar("fall_constraint", value)
  printf "      }\n"
}

function arcs(dir, name, setup, hold, delay, k, related) {
  if (name == clock) {
    printf "      clock : true;\n"
    return
  }
  if (times == "") {
    budgeted++
    if (dir == "input") {
      constraint("setup_rising", input_budget)
      constraint("hold_rising", 0)
    } else {
      delay = (bound == "max") ? output_budget : 0
      printf "      timing () {\n        related_pin : \"%s\";\n        timing_type : rising_edge;\n", clock
      scalar("cell_rise", delay); scalar("cell_fall", delay)
      scalar("rise_transition", slew); scalar("fall_transition", slew)
      printf "      }\n"
    }
    return
  }
  if (kind[name] == dir) measured++
  else if (!(name in through)) open++
  if (name in through) passing++
  if (kind[name] == dir && dir == "input") {
    constraint("setup_rising", period - first[name])
    constraint("hold_rising", second[name])
  } else if (kind[name] == dir) {
    delay = (bound == "max") ? first[name] : second[name]
    printf "      timing () {\n        related_pin : \"%s\";\n        timing_type : rising_edge;\n", clock
    scalar("cell_rise", delay); scalar("cell_fall", delay)
    scalar("rise_transition", slew); scalar("fall_transition", slew)
    printf "      }\n"
  }
  if (dir != "output") return
  for (k = 1; k <= paths[name]; k++) {
    related = path_bits[name, k]; gsub(/,/, " ", related)
    delay = (bound == "max") ? path_max[name, k] : path_min[name, k]
    printf "      timing () {\n        related_pin : \"%s\";\n        timing_type : combinational;\n", related
    printf "        timing_sense : non_unate;\n"
    scalar("cell_rise", delay); scalar("cell_fall", delay)
    scalar("rise_transition", slew); scalar("fall_transition", slew)
    printf "      }\n"
  }
}

function pin(dir, name) {
  printf "    pin (%s) {\n      direction : %s;\n      capacitance : %s;\n", name, dir, load
  arcs(dir, name)
  printf "    }\n"
}

END {
  if (count == 0) exit 1
  printf "library (%s) {\n  delay_model : table_lookup;\n  time_unit : \"1ps\";\n  voltage_unit : \"1V\";\n  current_unit : \"1mA\";\n", library
  printf "  pulling_resistance_unit : \"1kohm\";\n  leakage_power_unit : \"1nW\";\n  capacitive_load_unit (1, ff);\n"
  printf "  nom_process : 1.0;\n  nom_temperature : 25.0;\n  nom_voltage : 0.7;\n"
  for (t in types) {
    split(t, b, "_"); width = (b[1] > b[2]) ? b[1] - b[2] + 1 : b[2] - b[1] + 1
    printf "  type (bus_%s) {\n    base_type : array;\n    data_type : bit;\n    bit_width : %d;\n    bit_from : %s;\n    bit_to : %s;\n    downto : %s;\n  }\n", t, width, b[1], b[2], (b[1] >= b[2]) ? "true" : "false"
  }
  printf "  cell (%s) {\n    area : 0;\n", cell
  for (i = 1; i <= count; i++) {
    if (pin_type[i] == "") { pin(pin_dir[i], pin_name[i]); continue }
    printf "    bus (%s) {\n      bus_type : bus_%s;\n      direction : %s;\n      capacitance : %s;\n", pin_name[i], pin_type[i], pin_dir[i], load
    step = (pin_high[i] >= pin_low[i]) ? -1 : 1
    for (bit = pin_high[i]; ; bit += step) {
      pin(pin_dir[i], pin_name[i] "[" bit "]")
      if (bit == pin_low[i]) break
    }
    printf "    }\n"
  }
  printf "  }\n}\n"
  printf "%s %d measured %d through %d open %d budgeted\n", cell, measured, passing, open, budgeted > "/dev/stderr"
}
