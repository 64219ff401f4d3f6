#include "tb_check.h"

namespace feedtb {

std::vector<fr::Beat> library_beats(const Packet& packet) {
  std::vector<fr::Beat> beats(packet.beats.size());
  for (size_t i = 0; i < beats.size(); i++) {
    std::copy(packet.beats[i].begin(), packet.beats[i].end(), beats[i].data.begin());
    beats[i].keep = packet.keeps[i];
    beats[i].last = i + 1 == beats.size();
  }
  return beats;
}

void RecordChecker::arm(int channel, uint64_t e, const Session& session) {
  Track& track = tracks[channel];
  track = Track();
  track.armed = true;
  track.started = true;
  track.e = e;
  track.session = session;
}

void RecordChecker::arm_learn(int channel, const Session& session) {
  Track& track = tracks[channel];
  track = Track();
  track.armed = true;
  track.learn = true;
  track.session = session;
}

void RecordChecker::sent(const SentFrame& frame) {
  if (!frame.plan.data()) return;
  sent_[Key{frame.plan.channel, frame.line, frame.plan.retx, frame.plan.seq, frame.plan.count}].push_back(frame.last_cycle);
}

void RecordChecker::clear_totals() {
  data_records = gap_records = end_records = lost_messages = retx_records = 0;
  records_from[0] = records_from[1] = 0;
}

void RecordChecker::take(const Packet& packet) {
  uint64_t cycle = packet.first_cycle;
  fr::Record record;
  for (const auto& fault : fr::parse_record(library_beats(packet), record))
    log_.error(cycle, "records", "%s", fault.c_str());
  if (record.channel >= kNumChannels) {
    log_.error(cycle, "records", "channel %u out of range", record.channel);
    return;
  }
  int channel = record.channel;
  Track& track = tracks[channel];
  std::string what = fr::describe(record);
  if (!track.armed) {
    log_.error(cycle, "records", "channel %d is not armed: %s", channel, what.c_str());
    return;
  }
  if (track.ended) log_.error(cycle, "records", "record after the end record: %s", what.c_str());
  if (record.session != track.session)
    log_.error(cycle, "records", "session %s, channel %d has %s", fr::session_text(record.session).c_str(), channel,
               fr::session_text(track.session).c_str());

  // an armed channel that learns starts at the first message of its first record
  if (!track.started) {
    track.started = true;
    track.e = record.type == fr::kRecordData ? record.seq + record.skip : record.seq;
  }

  switch (record.type) {
    case fr::kRecordData: {
      data_records++;
      track.data++;
      uint64_t end = record.seq + record.count;
      if (record.count == 0 || record.count == 0xffff)
        log_.error(cycle, "records", "data record with count %u: %s", record.count, what.c_str());
      if (record.seq + record.skip != track.e || record.skip >= record.count)
        log_.error(cycle, "records", "expected the new messages to start at %llu: %s",
                   static_cast<unsigned long long>(track.e), what.c_str());
      if (record.payload.size() != record.payload_bytes)
        log_.error(cycle, "records", "%zu payload bytes with %u in the header", record.payload.size(),
                   record.payload_bytes);
      if (record.source > fr::kSourceRetxB) {
        log_.error(cycle, "records", "source %u: %s", record.source, what.c_str());
        break;
      }
      Bytes expected = streams_.blocks(channel, record.seq, end);
      if (record.payload != expected) {
        size_t at = 0;
        while (at < expected.size() && at < record.payload.size() && expected[at] == record.payload[at]) at++;
        log_.error(cycle, "records", "payload differs from the messages sent from byte %zu (%zu bytes, %zu sent): %s",
                   at, record.payload.size(), expected.size(), what.c_str());
      }
      int line = record.source & 1;
      bool retx = record.source >= fr::kSourceRetxA;
      records_from[line]++;
      retx_records += retx;
      auto it = sent_.find(Key{channel, line, retx, record.seq, record.count});
      uint64_t arrival = 0;
      bool found = false;
      if (it != sent_.end()) {
        for (uint64_t last : it->second) {
          if (last < cycle && (!found || last > arrival)) arrival = last;
          found = found || last < cycle;
        }
      }
      if (!found) {
        log_.error(cycle, "records", "line %c sent no such %s: %s", "AB"[line], retx ? "retransmission" : "packet",
                   what.c_str());
      } else {
        uint64_t latency = cycle - arrival;
        latency_worst = std::max(latency_worst, latency);
        latency_sum += latency;
        latency_count++;
        if (keep_latencies) latencies.push_back(latency);
      }
      track.e = std::max(track.e, end);
      break;
    }
    case fr::kRecordGap:
      gap_records++;
      track.gaps++;
      if (!allow_gaps) log_.error(cycle, "records", "gap record where none may be: %s", what.c_str());
      if (record.seq != track.e || record.first_lost != track.e || record.lost_count == 0)
        log_.error(cycle, "records", "expected a gap from %llu: %s", static_cast<unsigned long long>(track.e),
                   what.c_str());
      lost_messages += record.lost_count;
      track.lost += record.lost_count;
      track.e = record.first_lost + record.lost_count;
      break;
    case fr::kRecordEnd:
      end_records++;
      if (record.seq != track.e)
        log_.error(cycle, "records", "end record at %llu with E at %llu", static_cast<unsigned long long>(record.seq),
                   static_cast<unsigned long long>(track.e));
      track.ended = true;
      break;
    default:
      log_.error(cycle, "records", "record type %u", record.type);
      break;
  }
  track.last_cycle = cycle;
  if (on_record) on_record(record, packet);
  record.payload.clear();
  history[channel].push_back(std::move(record));
  history_cycles[channel].push_back(cycle);
}

}  // namespace feedtb
