/* Timing model of mdo_ram_sp for synthesis and static timing */

library (mdo_ram_macro) {
  technology (cmos);
  delay_model : table_lookup;
  time_unit : "1ps";
  voltage_unit : "1V";
  current_unit : "1mA";
  leakage_power_unit : "1pW";
  pulling_resistance_unit : "1kohm";
  capacitive_load_unit (1, ff);
  nom_process : 1;
  nom_temperature : 100;
  nom_voltage : 0.63;
  default_max_transition : 320;
  default_fanout_load : 1;
  default_input_pin_cap : 0;
  default_output_pin_cap : 0;
  default_inout_pin_cap : 0;
  slew_lower_threshold_pct_fall : 10;
  slew_upper_threshold_pct_fall : 90;
  slew_lower_threshold_pct_rise : 10;
  slew_upper_threshold_pct_rise : 90;
  input_threshold_pct_fall : 50;
  input_threshold_pct_rise : 50;
  output_threshold_pct_fall : 50;
  output_threshold_pct_rise : 50;
  slew_derate_from_library : 1;

  operating_conditions (PVT_0P63V_100C) {
    process : 1;
    temperature : 100;
    voltage : 0.63;
  }
  default_operating_conditions : PVT_0P63V_100C;

  lu_table_template (ram_delay) {
    variable_1 : input_net_transition;
    variable_2 : total_output_net_capacitance;
    index_1 ("5, 320");
    index_2 ("1, 500");
  }
  lu_table_template (ram_slew) {
    variable_1 : total_output_net_capacitance;
    index_1 ("1, 500");
  }
  lu_table_template (ram_check) {
    variable_1 : related_pin_transition;
    variable_2 : constrained_pin_transition;
    index_1 ("5, 320");
    index_2 ("5, 320");
  }

  /* The widest and deepest shapes in the design, narrower RAMs use the low bits. */
  type (ram_data) {
    base_type : array;
    data_type : bit;
    bit_width : 1024;
    bit_from : 1023;
    bit_to : 0;
    downto : true;
  }
  type (ram_address) {
    base_type : array;
    data_type : bit;
    bit_width : 17;
    bit_from : 16;
    bit_to : 0;
    downto : true;
  }

  /* Access and setup times are the figures of the platform's fakeram7 macros
     (218 ps clock to data, 50 ps setup and hold), taken for every shape. */
  cell (mdo_ram_macro) {
    area : 1000;
    interface_timing : true;
    dont_use : true;

    pin (clk) {
      direction : input;
      capacitance : 25;
      clock : true;
    }

    pin (ram_en) {
      direction : input;
      capacitance : 5;
      timing () {
        related_pin : "clk";
        timing_type : setup_rising;
        rise_constraint (ram_check) { values ("50, 50", "50, 50"); }
        fall_constraint (ram_check) { values ("50, 50", "50, 50"); }
      }
      timing () {
        related_pin : "clk";
        timing_type : hold_rising;
        rise_constraint (ram_check) { values ("50, 50", "50, 50"); }
        fall_constraint (ram_check) { values ("50, 50", "50, 50"); }
      }
    }

    pin (ram_we) {
      direction : input;
      capacitance : 5;
      timing () {
        related_pin : "clk";
        timing_type : setup_rising;
        rise_constraint (ram_check) { values ("50, 50", "50, 50"); }
        fall_constraint (ram_check) { values ("50, 50", "50, 50"); }
      }
      timing () {
        related_pin : "clk";
        timing_type : hold_rising;
        rise_constraint (ram_check) { values ("50, 50", "50, 50"); }
        fall_constraint (ram_check) { values ("50, 50", "50, 50"); }
      }
    }

    bus (ram_addr) {
      bus_type : ram_address;
      direction : input;
      capacitance : 5;
      timing () {
        related_pin : "clk";
        timing_type : setup_rising;
        rise_constraint (ram_check) { values ("50, 50", "50, 50"); }
        fall_constraint (ram_check) { values ("50, 50", "50, 50"); }
      }
      timing () {
        related_pin : "clk";
        timing_type : hold_rising;
        rise_constraint (ram_check) { values ("50, 50", "50, 50"); }
        fall_constraint (ram_check) { values ("50, 50", "50, 50"); }
      }
    }

    bus (ram_wdata) {
      bus_type : ram_data;
      direction : input;
      capacitance : 5;
      timing () {
        related_pin : "clk";
        timing_type : setup_rising;
        rise_constraint (ram_check) { values ("50, 50", "50, 50"); }
        fall_constraint (ram_check) { values ("50, 50", "50, 50"); }
      }
      timing () {
        related_pin : "clk";
        timing_type : hold_rising;
        rise_constraint (ram_check) { values ("50, 50", "50, 50"); }
        fall_constraint (ram_check) { values ("50, 50", "50, 50"); }
      }
    }

    bus (ram_rdata) {
      bus_type : ram_data;
      direction : output;
      max_capacitance : 500;
      timing () {
        related_pin : "clk";
        timing_type : rising_edge;
        timing_sense : non_unate;
        cell_rise (ram_delay) { values ("218, 218", "218, 218"); }
        cell_fall (ram_delay) { values ("218, 218", "218, 218"); }
        rise_transition (ram_slew) { values ("9, 227"); }
        fall_transition (ram_slew) { values ("9, 227"); }
      }
    }
  }
}
