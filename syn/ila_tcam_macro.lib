/* timing abstract of the TCAM bank macro, the same figures at every corner */
library (ila_tcam_macro) {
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
  operating_conditions (PVT_0P63V_100C) {
    process : 1;
    temperature : 100;
    voltage : 0.63;
  }
  default_operating_conditions : PVT_0P63V_100C;
  default_max_transition : 320;
  default_fanout_load : 1;
  default_cell_leakage_power : 0;
  input_threshold_pct_rise : 50;
  input_threshold_pct_fall : 50;
  output_threshold_pct_rise : 50;
  output_threshold_pct_fall : 50;
  slew_lower_threshold_pct_rise : 10;
  slew_upper_threshold_pct_rise : 90;
  slew_lower_threshold_pct_fall : 10;
  slew_upper_threshold_pct_fall : 90;
  slew_derate_from_library : 1;

  lu_table_template (tcam_load_template) {
    variable_1 : total_output_net_capacitance;
    index_1 ("2, 40");
  }

  type (tcam_key) {
    base_type : array;
    data_type : bit;
    bit_width : 320;
    bit_from : 319;
    bit_to : 0;
    downto : true;
  }
  type (tcam_addr) {
    base_type : array;
    data_type : bit;
    bit_width : 10;
    bit_from : 9;
    bit_to : 0;
    downto : true;
  }
  type (tcam_hits) {
    base_type : array;
    data_type : bit;
    bit_width : 1024;
    bit_from : 1023;
    bit_to : 0;
    downto : true;
  }

  cell (ila_tcam_macro) {
    /* the contract gives no area, so the macros add nothing to the synthesized area */
    area : 0;
    interface_timing : true;
    dont_use : true;
    dont_touch : true;

    pin (clk_i) {
      direction : input;
      clock : true;
      capacitance : 5.0;
    }

    /* search port */
    pin (search_valid_i) {
      direction : input;
      capacitance : 2.0;
      timing () {
        related_pin : "clk_i";
        timing_type : setup_rising;
        rise_constraint (scalar) { values ("250"); }
        fall_constraint (scalar) { values ("250"); }
      }
      timing () {
        related_pin : "clk_i";
        timing_type : hold_rising;
        rise_constraint (scalar) { values ("30"); }
        fall_constraint (scalar) { values ("30"); }
      }
    }
    bus (search_key_i) {
      bus_type : tcam_key;
      direction : input;
      capacitance : 2.0;
      timing () {
        related_pin : "clk_i";
        timing_type : setup_rising;
        rise_constraint (scalar) { values ("250"); }
        fall_constraint (scalar) { values ("250"); }
      }
      timing () {
        related_pin : "clk_i";
        timing_type : hold_rising;
        rise_constraint (scalar) { values ("30"); }
        fall_constraint (scalar) { values ("30"); }
      }
    }

    /* write port */
    pin (write_valid_i) {
      direction : input;
      capacitance : 1.0;
      timing () {
        related_pin : "clk_i";
        timing_type : setup_rising;
        rise_constraint (scalar) { values ("200"); }
        fall_constraint (scalar) { values ("200"); }
      }
      timing () {
        related_pin : "clk_i";
        timing_type : hold_rising;
        rise_constraint (scalar) { values ("30"); }
        fall_constraint (scalar) { values ("30"); }
      }
    }
    bus (write_addr_i) {
      bus_type : tcam_addr;
      direction : input;
      capacitance : 1.0;
      timing () {
        related_pin : "clk_i";
        timing_type : setup_rising;
        rise_constraint (scalar) { values ("200"); }
        fall_constraint (scalar) { values ("200"); }
      }
      timing () {
        related_pin : "clk_i";
        timing_type : hold_rising;
        rise_constraint (scalar) { values ("30"); }
        fall_constraint (scalar) { values ("30"); }
      }
    }
    bus (write_data_i) {
      bus_type : tcam_key;
      direction : input;
      capacitance : 1.0;
      timing () {
        related_pin : "clk_i";
        timing_type : setup_rising;
        rise_constraint (scalar) { values ("200"); }
        fall_constraint (scalar) { values ("200"); }
      }
      timing () {
        related_pin : "clk_i";
        timing_type : hold_rising;
        rise_constraint (scalar) { values ("30"); }
        fall_constraint (scalar) { values ("30"); }
      }
    }
    bus (write_mask_i) {
      bus_type : tcam_key;
      direction : input;
      capacitance : 1.0;
      timing () {
        related_pin : "clk_i";
        timing_type : setup_rising;
        rise_constraint (scalar) { values ("200"); }
        fall_constraint (scalar) { values ("200"); }
      }
      timing () {
        related_pin : "clk_i";
        timing_type : hold_rising;
        rise_constraint (scalar) { values ("30"); }
        fall_constraint (scalar) { values ("30"); }
      }
    }

    /* hit vector, launched at the edge that opens the cycle it is due in */
    bus (hit_o) {
      bus_type : tcam_hits;
      direction : output;
      max_capacitance : 40;
      timing () {
        related_pin : "clk_i";
        timing_type : rising_edge;
        timing_sense : non_unate;
        cell_rise (tcam_load_template) { values ("550, 550"); }
        cell_fall (tcam_load_template) { values ("550, 550"); }
        rise_transition (tcam_load_template) { values ("30, 90"); }
        fall_transition (tcam_load_template) { values ("30, 90"); }
      }
    }
  }
}
