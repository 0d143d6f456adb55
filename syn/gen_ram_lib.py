#!/usr/bin/env python3
"""Write a Liberty timing model and a LEF abstract for each RAM macro that synthesis found."""

import argparse
import sys
from pathlib import Path

# Figures of the ASAP7 platform's fakeram7 macros (slow and typical alike):
# clock to read data 218 ps, setup and hold 50 ps on every input, 5 fF input
# pins, 25 fF clock pin, output slew 9 ps at 5 fF to 227 ps at 500 fF.
CLOCK_TO_OUTPUT_PS = 218.0
SETUP_PS = 50.0
HOLD_PS = 50.0
INPUT_CAP_FF = 5.0
CLOCK_CAP_FF = 25.0
SLEW_INDEX_PS = (9.0, 227.0)
LOAD_INDEX_FF = (5.0, 500.0)
OUTPUT_SLEW_PS = (9.0, 227.0)
MAX_LOAD_FF = 500.0
MIN_PERIOD_PS = 157.0

# Abstract of a macro, only so that the buffering step can link it
PIN_PITCH_UM = 0.048


def header(name):
    return [
        f"library ({name}) {{",
        "  delay_model : table_lookup;",
        "  time_unit : \"1ps\";",
        "  voltage_unit : \"1V\";",
        "  current_unit : \"1mA\";",
        "  capacitive_load_unit (1, ff);",
        "  pulling_resistance_unit : \"1kohm\";",
        "  leakage_power_unit : \"1nW\";",
        "  nom_process : 1;",
        "  nom_temperature : 100;",
        "  nom_voltage : 0.63;",
        f"  default_max_transition : {SLEW_INDEX_PS[1]};",
        "  slew_lower_threshold_pct_rise : 20;",
        "  slew_upper_threshold_pct_rise : 80;",
        "  slew_lower_threshold_pct_fall : 20;",
        "  slew_upper_threshold_pct_fall : 80;",
        "  input_threshold_pct_rise : 50;",
        "  input_threshold_pct_fall : 50;",
        "  output_threshold_pct_rise : 50;",
        "  output_threshold_pct_fall : 50;",
        "  lu_table_template (sfr_delay) {",
        "    variable_1 : input_net_transition;",
        "    variable_2 : total_output_net_capacitance;",
        f"    index_1 (\"{SLEW_INDEX_PS[0]}, {SLEW_INDEX_PS[1]}\");",
        f"    index_2 (\"{LOAD_INDEX_FF[0]}, {LOAD_INDEX_FF[1]}\");",
        "  }",
        "  lu_table_template (sfr_slew) {",
        "    variable_1 : total_output_net_capacitance;",
        f"    index_1 (\"{LOAD_INDEX_FF[0]}, {LOAD_INDEX_FF[1]}\");",
        "  }",
        "  lu_table_template (sfr_check) {",
        "    variable_1 : related_pin_transition;",
        "    variable_2 : constrained_pin_transition;",
        f"    index_1 (\"{SLEW_INDEX_PS[0]}, {SLEW_INDEX_PS[1]}\");",
        f"    index_2 (\"{SLEW_INDEX_PS[0]}, {SLEW_INDEX_PS[1]}\");",
        "  }",
    ]


def flat_table(value):
    return f"values (\"{value}, {value}\", \"{value}, {value}\");"


def input_pin(name, width):
    kind = f"bus ({name}) {{\n      bus_type : {width};" if width else f"pin ({name}) {{"
    lines = [f"    {kind}", "      direction : input;", f"      capacitance : {INPUT_CAP_FF};"]
    for check, value in (("setup_rising", SETUP_PS), ("hold_rising", HOLD_PS)):
        lines += [
            "      timing () {",
            "        related_pin : \"clk\";",
            f"        timing_type : {check};",
            f"        rise_constraint (sfr_check) {{ {flat_table(value)} }}",
            f"        fall_constraint (sfr_check) {{ {flat_table(value)} }}",
            "      }",
        ]
    lines.append("    }")
    return lines


def cell(name, depth, width, address_width):
    address_type = f"{name}_addr"
    data_type = f"{name}_data"
    lines = []
    for type_name, bits in ((address_type, address_width), (data_type, width)):
        lines += [
            f"  type ({type_name}) {{",
            "    base_type : array;",
            "    data_type : bit;",
            f"    bit_width : {bits};",
            f"    bit_from : {bits - 1};",
            "    bit_to : 0;",
            "    downto : true;",
            "  }",
        ]
    lines += [
        f"  cell ({name}) {{",
        f"    area : {depth * width * 0.04:.1f};",
        "    dont_use : true;",
        "    interface_timing : true;",
        "    pin (clk) {",
        "      direction : input;",
        "      clock : true;",
        f"      capacitance : {CLOCK_CAP_FF};",
        f"      min_period : {MIN_PERIOD_PS};",
        "    }",
    ]
    lines += input_pin("we_in", None)
    lines += input_pin("waddr_in", address_type)
    lines += input_pin("wd_in", data_type)
    lines += input_pin("ce_in", None)
    lines += input_pin("raddr_in", address_type)
    lines += [
        "    bus (rd_out) {",
        f"      bus_type : {data_type};",
        "      direction : output;",
        f"      max_capacitance : {MAX_LOAD_FF};",
        "      timing () {",
        "        related_pin : \"clk\";",
        "        timing_type : rising_edge;",
        "        timing_sense : non_unate;",
        f"        cell_rise (sfr_delay) {{ {flat_table(CLOCK_TO_OUTPUT_PS)} }}",
        f"        cell_fall (sfr_delay) {{ {flat_table(CLOCK_TO_OUTPUT_PS)} }}",
        "        rise_transition (sfr_slew) "
        f"{{ values (\"{OUTPUT_SLEW_PS[0]}, {OUTPUT_SLEW_PS[1]}\"); }}",
        "        fall_transition (sfr_slew) "
        f"{{ values (\"{OUTPUT_SLEW_PS[0]}, {OUTPUT_SLEW_PS[1]}\"); }}",
        "      }",
        "    }",
        "  }",
    ]
    return lines


def abstract(name, width, address_width):
    pins = [("clk", "INPUT"), ("we_in", "INPUT"), ("ce_in", "INPUT")]
    for bus, bits, direction in (("waddr_in", address_width, "INPUT"),
                                 ("raddr_in", address_width, "INPUT"),
                                 ("wd_in", width, "INPUT"), ("rd_out", width, "OUTPUT")):
        pins += [(f"{bus}[{bit}]", direction) for bit in range(bits)]
    height = len(pins) * PIN_PITCH_UM
    lines = [f"MACRO {name}", "  CLASS BLOCK ;", "  ORIGIN 0 0 ;",
             f"  SIZE 10.000 BY {height:.3f} ;"]
    for index, (pin, direction) in enumerate(pins):
        low = index * PIN_PITCH_UM
        lines += [f"  PIN {pin}", f"    DIRECTION {direction} ;", "    USE SIGNAL ;",
                  "    PORT", "      LAYER M4 ;",
                  f"      RECT 0.000 {low:.3f} 0.024 {low + 0.024:.3f} ;",
                  "    END", f"  END {pin}"]
    lines.append(f"END {name}")
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("macros", type=Path, help="lines of name, depth, width and address bits")
    parser.add_argument("output", type=Path, help="Liberty file")
    parser.add_argument("--lef", type=Path, help="LEF file of the abstracts")
    args = parser.parse_args()

    # Read every macro list given by the synthesis runs
    macros = {}
    for line in args.macros.read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        if len(fields) != 4:
            print(f"gen_ram_lib: unreadable line '{line}'", file=sys.stderr)
            return 1
        name, depth, width, address_width = fields[0], *map(int, fields[1:])
        macros[name] = (depth, width, address_width)

    # Write one cell per macro
    text = header("sfr_ram_macros")
    for name in sorted(macros):
        text += cell(name, *macros[name])
    text.append("}")
    args.output.write_text("\n".join(text) + "\n")
    print(f"gen_ram_lib: {len(macros)} macro cells written to {args.output}")

    # Write the abstracts for the buffering step
    if args.lef:
        text = ["VERSION 5.8 ;", "BUSBITCHARS \"[]\" ;", "DIVIDERCHAR \"/\" ;"]
        for name in sorted(macros):
            depth, width, address_width = macros[name]
            text += abstract(name, width, address_width)
        text.append("END LIBRARY")
        args.lef.write_text("\n".join(text) + "\n")
        print(f"gen_ram_lib: {len(macros)} abstracts written to {args.lef}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
