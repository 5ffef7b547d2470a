// Front of the receive chain composed from the unit models
#pragma once

#include <memory>
#include <vector>

#include "tg_model.h"
#include "tg_model_cdc.h"
#include "tg_model_cpr.h"
#include "tg_model_demap.h"
#include "tg_model_foe.h"
#include "tg_model_frm.h"
#include "tg_model_ingress.h"
#include "tg_model_mimo.h"
#include "tg_model_tr.h"

namespace tgm {

struct FrontCycleInput {
  bool reset = false;      // datapath reset: every unit, tg_cdc's banks kept
  bool csr_reset = false;  // hard reset, which also clears tg_cdc's bank selection
  bool adc_valid = false;
  AdcVector adc;
  int32_t coarse_word = 0;  // tg_foe's W during this cycle
  IngressConfig ingress;
  CdcCycleInput cdc;  // controls and coefficient port; the vector comes from tg_ingress
  TrCycleInput tr;    // controls and configuration; the vector comes from tg_cdc
};

struct FrontCycleOutput {
  IngressCycleOutput ingress;
  PreRotatorOutput prerotator;
  CdcCycleOutput cdc;
  TrCycleOutput tr;
};

// tg_ingress, the pre-rotator, tg_cdc and tg_tr, one clock cycle at a time. Every unit takes the outputs that the
// unit before it showed after the previous edge, as the registered ports do in the design.
class FrontModel {
 public:
  explicit FrontModel(int ns) : ns_(ns), ingress_(ns), prerotator_(ns), cdc_(ns), tr_(ns) {}

  FrontCycleOutput cycle(const FrontCycleInput& in) {
    FrontCycleOutput out;
    if (in.reset) {
      ingress_ = IngressCycleModel(ns_);
      prerotator_ = PreRotatorModel(ns_);
      tr_ = TrModel(ns_);
      CdcCycleInput c = in.cdc;
      c.reset = true;
      c.csr_reset = in.csr_reset;
      c.valid = false;
      c.x.assign(ns_, Sample{});
      c.y.assign(ns_, Sample{});
      out.cdc = cdc_.cycle(c);
      out.cdc.valid = false;
      last_ = out;
      return out;
    }

    TrCycleInput t = in.tr;
    t.valid = last_.cdc.valid;
    t.suspect = last_.cdc.suspect;
    t.x = last_.cdc.x;
    t.y = last_.cdc.y;
    // tg_cdc's first vectors carry no defined data, and the model takes them as zeros
    t.x.resize(ns_);
    t.y.resize(ns_);
    out.tr = tr_.cycle(t);

    CdcCycleInput c = in.cdc;
    c.valid = last_.prerotator.valid;
    c.suspect = last_.prerotator.suspect;
    c.x = last_.prerotator.x;
    c.y = last_.prerotator.y;
    c.x.resize(ns_);
    c.y.resize(ns_);
    out.cdc = cdc_.cycle(c);

    PreRotatorInput p;
    p.valid = last_.ingress.valid;
    p.suspect = last_.ingress.vector.suspect;
    p.x = last_.ingress.vector.samples.x;
    p.y = last_.ingress.vector.samples.y;
    p.word = in.coarse_word;
    p.restart = in.tr.restart;
    out.prerotator = prerotator_.cycle(p);

    out.ingress = ingress_.cycle(in.adc_valid, in.adc, in.ingress);
    last_ = out;
    return out;
  }

 private:
  int ns_;
  IngressCycleModel ingress_;
  PreRotatorModel prerotator_;
  CdcModel cdc_;
  TrModel tr_;
  FrontCycleOutput last_;
};

}  // namespace tgm
