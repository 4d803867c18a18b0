{
  value[$1] = $2
}

$1 == "timed" {
  value["timed"] = substr($0, 7)
}

$1 ~ /^(input|output)_max_path$/ {
  port_pin[$1] = $3
}

END {
  numeric = "^-?[0-9]+(\\.[0-9]+)?$"
  split("period cells macros area macro_area wns tns violating_endpoints worst_slack async_pins", numbers, " ")
  for (i in numbers) {
    key = numbers[i]
    if (!(key in value) || value[key] !~ numeric) {
      printf "timing summary %s: missing or unparsed field %s\n", FILENAME, key > "/dev/stderr"
      exit 1
    }
  }
  split("input_max_path output_max_path", kinds, " ")
  for (i in kinds) {
    key = kinds[i]
    if (!(key in value) || (value[key] != "none" && (value[key] !~ numeric || port_pin[key] == ""))) {
      printf "timing summary %s: missing or unparsed field %s\n", FILENAME, key > "/dev/stderr"
      exit 1
    }
  }
  split("design corner worst_start worst_end timed", names, " ")
  for (i in names) {
    if (value[names[i]] == "") {
      printf "timing summary %s: missing field %s\n", FILENAME, names[i] > "/dev/stderr"
      exit 1
    }
  }
  printf "%s at %s, %d ps: %d cells, %.1f um2 of which %d macros take %.1f um2, WNS %.1f ps, TNS %.1f ps, %d violating endpoints\n",
    value["design"], value["corner"], value["period"], value["cells"], value["area"], value["macros"], value["macro_area"],
    value["wns"], value["tns"], value["violating_endpoints"]
  printf "worst path %s -> %s, slack %.1f ps\n", value["worst_start"], value["worst_end"], value["worst_slack"]
  for (i = 1; i <= 2; i++) {
    key = kinds[i]
    if (value[key] == "none")
      printf "worst %s port path: none\n", substr(key, 1, index(key, "_") - 1)
    else
      printf "worst %s port path %s, slack %.1f ps\n", substr(key, 1, index(key, "_") - 1), port_pin[key], value[key]
  }
  printf "timed: %s\n", value["timed"]
  if (value["async_pins"] == 0)
    printf "no asynchronous set or reset pin in the netlist\n"
  else
    printf "%d asynchronous set or reset pins\n", value["async_pins"]
}
