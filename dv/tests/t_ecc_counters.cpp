// ECC counter tests

#include "ecc.h"

namespace tb {
namespace {

constexpr uint64_t kTop = ~uint64_t{0};

struct Counts {
  uint64_t packets = 0;
  uint64_t bytes = 0;
};

Counts countsOf(const fa::Completion& completion) {
  return {completion.data[0] | uint64_t{completion.data[1]} << 32,
          completion.data[2] | uint64_t{completion.data[3]} << 32};
}

fa::Completion unordered(Env& env, uint64_t number) {
  env.host.drain();
  fa::Completion completion;
  if (!env.host.unorderedDone(number, &completion)) env.abort("no completion for command %llu", (unsigned long long)number);
  return completion;
}

// Planted words of one trial: one flipped bit, or two in the same word so that the pair is
// uncorrectable
fa::CounterWords planted(Env& env, uint64_t packets, uint64_t bytes, bool twoBits) {
  fa::CounterWords words = fa::encode_counter({packets, bytes, false, false, false});
  bool byteWord = env.rng().below(2);
  unsigned base = byteWord ? 73 : 0;
  unsigned width = byteWord ? 74 : 73;
  unsigned first = env.rng().below(width);
  std::vector<unsigned> bits = {base + first};
  if (twoBits) bits.push_back(base + (first + 1 + env.rng().below(width - 1)) % width);
  return ecc::flippedCounter(words, bits);
}

uint64_t uncCount(Env& env) { return env.apb.read(reg::kUncCount); }
uint64_t corCount(Env& env) { return env.apb.read(reg::kCorCount); }

}  // namespace

TB_TEST(t_ecc_counter_raw, 810) {
  ecc::setUp(env);
  fa::Rule rule = ecc::ipv4At(700, 40, 0xb001);
  ecc::insertAt(env, rule);
  const unsigned r = rule.number;
  KeyTraffic gaps;
  gaps.mode = KeyMode::kGaps;

  // Hit the pair at each delay after a raw-mode write
  unsigned before = 0;
  unsigned after = 0;
  for (unsigned delay = 0; delay < 32; ++delay) {
    bool twoBits = delay % 2;
    fa::CounterWords words = planted(env, 1000 + delay, 64000 + delay, twoBits);
    unsigned status = fa::kEccClean;
    fa::CounterPair decoded = fa::decode_counter(words, &status);
    fa::Key key = place::hitsOf(env, rule, 1).front();
    uint64_t cor = corCount(env);
    uint64_t unc = uncCount(env);
    env.host.writeArgs(fa::cmd_raw_cnt_write_raw(r, words));
    env.host.pushUnordered(fa::cmd_raw_cnt_write_raw(r, words));
    env.tick(delay);
    sendKeys(env, {key}, gaps);
    fa::Completion read = unordered(env, env.host.pushUnordered(fa::cmd_read_counter(r, true)));
    Counts counts = countsOf(read);
    bool hitAfter = counts.packets == decoded.packets + 1 && counts.bytes == decoded.bytes + key.frame_len;
    bool hitBefore = counts.packets == decoded.packets && counts.bytes == decoded.bytes;
    env.check(hitAfter || hitBefore, "delay %u: read %llu packets %llu bytes after a write decoding to %llu and %llu",
              delay, (unsigned long long)counts.packets, (unsigned long long)counts.bytes,
              (unsigned long long)decoded.packets, (unsigned long long)decoded.bytes);
    env.check(read.uncorrectable == twoBits, "delay %u: UNCORRECTABLE flag %u with %u planted bits", delay,
              read.uncorrectable, twoBits ? 2 : 1);
    uint64_t events = twoBits ? uncCount(env) - unc : corCount(env) - cor;
    env.check(events == 1 && (twoBits ? corCount(env) == cor : uncCount(env) == unc),
              "delay %u: %llu events recorded for one planted word", delay, (unsigned long long)events);
    hitAfter ? ++after : ++before;
  }
  env.progress("hits after the write: %u, before it: %u", after, before);
  env.check(after > 0 && before > 0, "the delays did not place hits on both sides of the write");
  env.host.checkEcc(env.reference.current(), "after the hits");

  // Hit a planted pair back to back, so that every hit after the first takes the pair forwarded
  for (bool twoBits : {false, true}) {
    ecc::writeCounterRaw(env, r, planted(env, 9000, 90000, twoBits));
    uint64_t cor = corCount(env);
    uint64_t unc = uncCount(env);
    ecc::sendFull(env, place::hitsOf(env, rule, 40));
    uint64_t events = twoBits ? uncCount(env) - unc : corCount(env) - cor;
    env.progress("%s pair hit back to back: %llu events", twoBits ? "uncorrectable" : "corrected",
                 (unsigned long long)events);
    env.check(events == 1, "%llu events for one planted word under back-to-back hits", (unsigned long long)events);
    fa::Completion read = env.host.run(fa::cmd_read_counter(r, true));
    env.check(read.uncorrectable == twoBits, "read-and-clear after the hits: UNCORRECTABLE %u", read.uncorrectable);
  }
  env.host.checkEcc(env.reference.current(), "after the back-to-back hits");

  // Read and clear at each delay after the write
  for (unsigned delay = 0; delay < 16; ++delay) {
    bool twoBits = delay % 2;
    fa::CounterWords words = planted(env, 5000 + delay, 7000 + delay, twoBits);
    env.host.writeArgs(fa::cmd_raw_cnt_write_raw(r, words));
    env.host.push(fa::cmd_raw_cnt_write_raw(r, words));
    env.tick(delay);
    env.host.push(fa::cmd_raw_cnt_read(r, delay % 4 < 2));
    env.host.push(fa::cmd_read_counter(r, true));
    env.host.push(fa::cmd_raw_cnt_read(r, false));
    env.host.drain();
  }
  env.host.checkEcc(env.reference.current(), "after the read-and-clears");

  // Scrub the pair at each offset from the write
  unsigned scrubAfter = 0;
  unsigned scrubBefore = 0;
  fa::Model& model = env.reference.current();
  for (unsigned offset = 0; offset < 24; ++offset) {
    bool twoBits = offset % 2;
    uint64_t start = ecc::scrubReads(env);
    model.scrub(unsigned(start - (uint64_t(model.scrub_passes()) * fa::kNumBuckets + (model.scrub_pointer() & 0xff))));
    unsigned index = unsigned((start + offset) % fa::kNumRules);
    fa::CounterWords old = model.counter_words(index);
    fa::CounterWords words = planted(env, 300 + offset, 400 + offset, twoBits);
    fa::Command write = fa::cmd_raw_cnt_write_raw(index, words);
    uint64_t cor = corCount(env);
    uint64_t unc = uncCount(env);
    env.host.writeArgs(write);
    env.apb.write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlScrubEn);
    env.host.push(write);
    while (ecc::scrubReads(env) < start + offset + 16) env.tick();
    env.apb.write(reg::kCtrl, reg::kCtrlEnable);
    ecc::settleFixes(env, 100);
    uint64_t reads = ecc::scrubReads(env) - start;
    uint64_t events = twoBits ? uncCount(env) - unc : corCount(env) - cor;
    env.check(events <= 1, "scrub offset %u: %llu events for one planted word", offset, (unsigned long long)events);

    // Repeat the reads on the model, on the block's side of the write
    model.scrub(offset);
    if (events == 1) {
      ++scrubAfter;
      model.scrub(unsigned(reads - offset));
    } else {
      ++scrubBefore;
      model.execute(fa::cmd_raw_cnt_write_raw(index, old));
      model.scrub(1);
      model.execute(write);
      model.scrub(unsigned(reads - offset - 1));
    }
    env.host.push(fa::cmd_raw_cnt_read(index, false));
    env.host.push(fa::cmd_raw_cnt_read(index, true));
    env.host.push(fa::cmd_read_counter(index, false));
    env.host.drain();
    env.host.checkEcc(env.reference.current(), "after a scrub read near the write");
  }
  env.progress("scrub reads after the write: %u, before it: %u", scrubAfter, scrubBefore);
  env.check(scrubAfter > 0 && scrubBefore > 0, "the offsets did not place scrub reads on both sides of the write");

  // Hit a flipped pair at 2^64-2 with a 9,000-byte frame while it is read and cleared
  unsigned hitFirst = 0;
  unsigned clearFirst = 0;
  for (unsigned delay = 0; delay < 24; ++delay) {
    fa::CounterWords words = ecc::flippedCounter(fa::encode_counter({kTop - 1, kTop - 1, false, false, false}),
                                                 {env.rng().below(147)});
    ecc::writeCounterRaw(env, r, words);
    fa::Key key = place::hitsOf(env, rule, 1).front();
    key.frame_len = 9000;
    env.apb.write(reg::kIrqStatus, reg::kIrqCounterSat);
    uint64_t cor = corCount(env);
    env.host.writeArgs(fa::cmd_read_counter(r, true));
    uint64_t number = env.host.pushUnordered(fa::cmd_read_counter(r, true));
    env.tick(delay);
    sendKeys(env, {key}, gaps);
    fa::Completion first = unordered(env, number);
    fa::Completion second = unordered(env, env.host.pushUnordered(fa::cmd_read_counter(r, true)));
    Counts read = countsOf(first);
    Counts rest = countsOf(second);
    bool sat = env.apb.read(reg::kIrqStatus) & reg::kIrqCounterSat;
    if (read.packets == kTop) {
      ++hitFirst;
      env.check(read.bytes == kTop && first.sat_packets && first.sat_bytes && !first.corrected && sat &&
                    rest.packets == 0 && rest.bytes == 0,
                "delay %u: hit before the clear, read %s and then %llu packets", delay, fa::to_string(first).c_str(),
                (unsigned long long)rest.packets);
    } else {
      ++clearFirst;
      env.check(read.packets == kTop - 1 && read.bytes == kTop - 1 && !first.sat_packets && first.corrected &&
                    rest.packets == 1 && rest.bytes == 9000 && !sat,
                "delay %u: clear before the hit, read %s and then %llu packets %llu bytes", delay,
                fa::to_string(first).c_str(), (unsigned long long)rest.packets, (unsigned long long)rest.bytes);
    }
    env.check(!first.uncorrectable && corCount(env) - cor == 1, "delay %u: %llu corrected events, flag %u", delay,
              (unsigned long long)(corCount(env) - cor), first.uncorrectable);
  }
  env.progress("corner case: hit first %u times, clear first %u times", hitFirst, clearFirst);
  env.check(hitFirst > 0 && clearFirst > 0, "the delays did not place the hit on both sides of the clear");
  env.host.checkEcc(env.reference.current(), "after the corner case");
}

}  // namespace tb
