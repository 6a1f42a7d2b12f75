// Verilator model of a testbench

#pragma once

#include "Vdut.h"

// Hold the clock input low from construction, so that the first high value
// the tests drive is a rising edge as in the event simulator. Every other
// variable keeps its random initial value.
class Vtop final : public Vdut {
  public:
    explicit Vtop(const char* name) : Vdut{name} { BLR_TB_CLOCK = 0; }
};
