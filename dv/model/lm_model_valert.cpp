// Regulator alert: synchronizers, filters, trip, handoff and timers.
#include "lm_model_impl.h"

namespace lm {

void valert_model::reset(const model_size& size) {
  size_ = size;
  rail.assign(size.rails, rail_state());
  captured.assign(size.cores, 0);
  droop_level.assign(size.rails, 0);
  vfseq_hold.assign(size.rails, false);
  safe_stuck.assign(size.rails, false);
  safe_handoff.assign(size.rails, false);
  known.assign(size.rails, true);
  pub.reload.assign(size.rails, false);
  pub.freeze.assign(size.rails, false);
  pub.ceiling.assign(size.rails, 0);
  pub.cap.assign(size.cores, 0xff);
  stat.alert.assign(size.rails, false);
  stat.filtered.assign(size.rails, false);
  stat.trip.assign(size.rails, false);
  stat.hold.assign(size.rails, false);
  stat.trip_pulse.assign(size.rails, false);
}

}  // namespace lm
