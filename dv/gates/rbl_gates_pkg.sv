// Gate-level test package

`timescale 1ns / 1ps

package rbl_gates_pkg;
  import rbl_pkg::*;
  import rbl_env_pkg::*;

  `include "rbl_test_gates.svh"
endpackage
