#include "drn_msg_model.h"

#include "drn_frame.h"

namespace drn {

void MsgModel::start(int channel, int gen, int prn) {
  Channel &ch = channels_[channel];
  ch.started = true;
  ch.gen = gen;
  ch.prn = prn;
  ch.reference = false;
}

MsgDecision MsgModel::decide(const DecodedFrame &frame) {
  MsgDecision decision;
  bool crc = crc_ok(frame.bits);
  decision.pass = frame.converged && crc;
  Channel &ch = channels_[frame.channel];
  if (!ch.started || ch.gen != frame.gen) {
    decision.outcome = MsgOutcome::Stale;
    counters.stale++;
    return decision;
  }
  if (!frame.converged) {
    decision.outcome = MsgOutcome::NoConvergence;
    decision.drop_event = true;
    counters.noconv++;
    return decision;
  }
  if (!crc) {
    decision.outcome = MsgOutcome::CrcFail;
    decision.drop_event = true;
    counters.crc++;
    return decision;
  }
  uint32_t sow = message_sow(frame.bits);
  int type = message_type(frame.bits);
  if (sow >= SOW_LIMIT) {
    decision.outcome = MsgOutcome::SowRange;
    decision.drop_event = true;
    counters.sow++;
    return decision;
  }

  // continuity against the last checked frame, masked or not
  bool jump = false;
  if (ch.reference) {
    uint32_t expect = uint32_t((uint64_t(ch.ref_sow) + uint16_t(frame.seq - ch.ref_seq)) % SOW_LIMIT);
    jump = sow != expect;
  }
  if (jump) counters.sow_jump++;
  ch.reference = true;
  ch.ref_sow = sow;
  ch.ref_seq = frame.seq;

  if (!((type_mask >> type) & 1)) {
    decision.outcome = MsgOutcome::Masked;
    counters.masked++;
    return decision;
  }
  decision.outcome = MsgOutcome::Released;
  counters.release++;
  MsgEntry &entry = decision.entry;
  entry.channel = frame.channel;
  entry.gen = frame.gen;
  entry.prn = ch.prn;
  entry.type = type;
  entry.sow = sow;
  entry.status = frame.status & 0xfff;
  entry.iterations = frame.iterations;
  entry.flags = (jump ? 1 : 0) | (frame.polarity ? 2 : 0);
  entry.seq = frame.seq;
  entry.rx_count = frame.rx_count;
  entry.bits = frame.bits;
  return decision;
}

}  // namespace drn
