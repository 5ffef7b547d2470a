// APB4 master for tg_top's register port
#pragma once

#include <cstdint>
#include <cstdio>
#include <functional>

#include "Vtg_top.h"

struct ApbResult {
  bool done = false;
  bool error = false;
  uint32_t data = 0;
  int wait_states = 0;
};

class Apb {
 public:
  Apb(Vtg_top* top, std::function<void()> step) : top_(top), step_(std::move(step)) { idle(); }

  void idle() {
    top_->s_apb_psel = 0;
    top_->s_apb_penable = 0;
    top_->s_apb_pwrite = 0;
    top_->s_apb_paddr = 0;
    top_->s_apb_pwdata = 0;
    top_->s_apb_pstrb = 0;
    top_->s_apb_pprot = 0;
  }

  // Called by the bench before every rising edge
  void sample() {
    if (top_->s_apb_psel && top_->s_apb_penable && top_->s_apb_pready) {
      last_.done = true;
      last_.error = top_->s_apb_pslverr;
      last_.data = top_->s_apb_prdata;
    }
  }

  // Setup phase in the current cycle, the access phase follows from the next one
  void setup(uint16_t addr, bool write, uint32_t data = 0, uint8_t strobe = 0xF) {
    top_->s_apb_psel = 1;
    top_->s_apb_penable = 0;
    top_->s_apb_pwrite = write;
    top_->s_apb_paddr = addr;
    top_->s_apb_pwdata = write ? data : 0;
    top_->s_apb_pstrb = write ? strobe : 0;
    top_->s_apb_pprot = 0;
  }

  ApbResult access(int max_wait = 16) {
    last_ = ApbResult();
    top_->s_apb_penable = 1;
    for (int wait = 0; wait < max_wait && !last_.done; wait++) {
      step_();
      if (!last_.done) last_.wait_states++;
    }
    if (!last_.done) {
      fprintf(stderr, "apb: no pready for address 0x%04x\n", static_cast<unsigned>(top_->s_apb_paddr));
      failures++;
    }
    idle();
    return last_;
  }

  ApbResult transfer(uint16_t addr, bool write, uint32_t data = 0, uint8_t strobe = 0xF) {
    setup(addr, write, data, strobe);
    step_();
    return access();
  }

  // Read and write with the expected PSLVERR
  uint32_t read(uint16_t addr, bool expect_error = false) {
    ApbResult result = transfer(addr, false);
    check_error(addr, result, expect_error, "read");
    return result.data;
  }

  void write(uint16_t addr, uint32_t data, bool expect_error = false, uint8_t strobe = 0xF) {
    ApbResult result = transfer(addr, true, data, strobe);
    check_error(addr, result, expect_error, "write");
  }

  int failures = 0;

 private:
  void check_error(uint16_t addr, const ApbResult& result, bool expect_error, const char* kind) {
    if (result.done && result.error != expect_error) {
      fprintf(stderr, "apb: %s 0x%04x pslverr %d, expected %d\n", kind, addr, result.error, expect_error);
      failures++;
    }
  }

  Vtg_top* top_;
  std::function<void()> step_;
  ApbResult last_;
};
