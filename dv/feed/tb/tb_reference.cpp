#include <deque>
#include <map>

#include "feed_ref.h"
#include "tb_ports.h"

namespace feedtb {

namespace fr = feed_ref;

namespace {

// the reference model behind the pins, to run the harness without the RTL; records and
// requests leave one beat a cycle and wait without limit while not taken
class ReferenceDesign : public Design {
 public:
  ReferenceDesign() : model_(fr::Model::Options{4, false, true}) {}

  void settle(Ports& ports) override {
    inputs_ = ports;
    ports.rec.tvalid = !records_.empty();
    show(ports.rec, records_);
    ports.tx.tvalid = !requests_.empty();
    show(ports.tx, requests_);
    ports.o_pready = ports.i_rst_n;
    ports.o_prdata = 0;
    ports.o_pslverr = 0;
    if (ports.i_rst_n && ports.i_psel && ports.i_penable) {
      fr::ApbResult result = ports.i_pwrite ? fr::ApbResult{} : model_.read(ports.i_paddr, cycle_);
      if (ports.i_pwrite) result = model_.write(ports.i_paddr, ports.i_pwdata, cycle_);
      ports.o_prdata = result.data;
      ports.o_pslverr = result.slverr;
    }
    ports.o_irq = ports.i_rst_n && model_.irq();
  }

  void edge() override {
    const Ports& in = inputs_;
    if (!in.i_rst_n) {
      model_.reset(cycle_);
      records_.clear();
      requests_.clear();
      for (int l = 0; l < kNumLines; l++) {
        beats_[l].clear();
        synced_[l] = false;
      }
      cycle_++;
      return;
    }
    for (int l = 0; l < kNumLines; l++) {
      const RxPins& rx = in.rx[l];
      if (!rx.tvalid) continue;
      fr::Beat beat;
      std::copy(rx.tdata.begin(), rx.tdata.end(), beat.data.begin());
      beat.keep = rx.tkeep;
      beat.last = rx.tlast;
      beat.user = rx.tuser;
      beats_[l].push_back(beat);
      if (!rx.tlast) continue;
      if (!synced_[l]) {
        synced_[l] = true;
        model_.resync(static_cast<unsigned>(l));
      } else {
        model_.frame(static_cast<unsigned>(l), fr::from_beats(beats_[l]), cycle_);
      }
      beats_[l].clear();
    }
    if (in.rec.tready && !records_.empty()) records_.pop_front();
    if (in.tx.tready && !requests_.empty()) requests_.pop_front();

    model_.run_until(cycle_);
    std::multimap<uint64_t, fr::Record> decided;
    for (unsigned c = 0; c < fr::kNumChannels; c++) {
      for (auto& out : model_.take_records(c)) decided.emplace(out.cycle, out.record);
    }
    for (auto& [cycle, record] : decided) {
      for (const auto& beat : fr::build_record(record)) records_.push_back(beat);
    }
    for (auto& out : model_.take_requests()) requests_.push_back(fr::build_request(out.request));
    cycle_++;
  }

  bool take_error() override { return false; }

 private:
  static void show(StreamOut& pins, const std::deque<fr::Beat>& queue) {
    if (queue.empty()) return;
    const fr::Beat& beat = queue.front();
    std::copy(beat.data.begin(), beat.data.end(), pins.tdata.begin());
    pins.tkeep = beat.keep;
    pins.tlast = beat.last;
  }

  fr::Model model_;
  Ports inputs_;
  uint64_t cycle_ = 0;
  std::vector<fr::Beat> beats_[kNumLines];
  bool synced_[kNumLines] = {false, false};
  std::deque<fr::Beat> records_;
  std::deque<fr::Beat> requests_;
};

}  // namespace

std::unique_ptr<Design> make_reference_design() { return std::make_unique<ReferenceDesign>(); }

}  // namespace feedtb
