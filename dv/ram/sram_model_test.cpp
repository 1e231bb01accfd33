#include <cstdio>
#include <functional>
#include <stdexcept>
#include <string>
#include <vector>

#include "sram_model.h"

using tmb::RowBits;
using tmb::SramModel;

namespace {

int failures = 0;
int checks = 0;

void expect(bool condition, const std::string& what) {
  ++checks;
  if (!condition) {
    ++failures;
    std::printf("  check failed: %s\n", what.c_str());
  }
}

RowBits ones(int width) {
  RowBits row{};
  for (int bit = 0; bit < width; ++bit) tmb::set_row_bit(row, bit, true);
  return row;
}

RowBits single(int bit) {
  RowBits row{};
  tmb::set_row_bit(row, bit, true);
  return row;
}

bool cell(SramModel& model, int row, int bit) { return tmb::row_bit(model.peek(row), bit); }

// FAULT-FREE BEHAVIOUR

void test_plain() {
  SramModel model(16, 146, 7);
  SramModel again(16, 146, 7);
  SramModel other(16, 146, 8);
  bool same = true;
  bool differs = false;
  for (int row = 0; row < 16; ++row) {
    same = same && model.peek(row) == again.peek(row);
    differs = differs || model.peek(row) != other.peek(row);
    expect((model.peek(row)[2] >> 18) == 0, "bits above the width are zero");
  }
  expect(same, "equal seeds give equal contents");
  expect(differs, "different seeds give different contents");

  RowBits data{0x0123456789ABCDEFull, 0xFEDCBA9876543210ull, 0x3FFFFull};
  model.write(5, data, 10);
  expect(model.read(5, 11) == data, "read returns written data");
  RowBits wide = data;
  wide[2] = ~uint64_t{0};
  model.write(6, wide, 12);
  expect(model.read(6, 13) == data, "write data is cut to the width");

  const RowBits old = model.peek(3);
  expect(model.read_during_write(3, 3, data, 20) == old, "read during write returns old data");
  expect(model.peek(3) == data, "read during write stores new data");

  bool threw = false;
  try {
    model.read(16, 0);
  } catch (const std::out_of_range&) {
    threw = true;
  }
  expect(threw, "read beyond the depth throws");
}

// CELL FAULTS

void test_stuck_at() {
  SramModel model(8, 16, 1);
  model.inject("SA0 row=2 bit=3");
  model.inject("SA1 row=2 bit=4");
  expect(!cell(model, 2, 3) && cell(model, 2, 4), "stuck values forced at injection");
  model.write(2, ones(16), 1);
  RowBits expected = ones(16);
  tmb::set_row_bit(expected, 3, false);
  expect(model.read(2, 2) == expected, "SA0 holds 0 under a write of ones");
  model.write(2, RowBits{}, 3);
  expect(model.read(2, 4) == single(4), "SA1 holds 1 under a write of zeros");
}

void test_transition() {
  SramModel model(8, 16, 2);
  model.inject("TF row=1 bit=0 fail=rise");
  model.write(1, RowBits{}, 1);
  model.write(1, ones(16), 2);
  expect(!cell(model, 1, 0), "rising transition fails");
  expect(cell(model, 1, 1), "neighbour rises");
  model.inject("TF row=1 bit=5 fail=fall");
  model.write(1, RowBits{}, 3);
  expect(cell(model, 1, 5), "falling transition fails");
  model.write(1, ones(16), 4);
  expect(cell(model, 1, 5), "rising transition of a fall fault works");
}

// COUPLING FAULTS

void test_coupling() {
  SramModel model(8, 16, 3);
  model.inject("CFIN arow=1 abit=0 vrow=4 vbit=2 on=rise");
  model.write(1, RowBits{}, 1);
  model.write(4, RowBits{}, 2);
  model.write(1, single(0), 3);
  expect(cell(model, 4, 2), "inversion on rise flips victim");
  model.write(1, single(0), 4);
  expect(cell(model, 4, 2), "no transition, no effect");
  model.write(1, RowBits{}, 5);
  expect(cell(model, 4, 2), "fall does not trigger a rise coupling");
  model.write(1, single(0), 6);
  expect(!cell(model, 4, 2), "second rise flips victim back");

  SramModel idempotent(8, 16, 4);
  idempotent.inject("CFID arow=0 abit=1 vrow=0 vbit=7 on=fall value=1");
  idempotent.write(0, ones(16), 1);
  idempotent.write(0, RowBits{}, 2);
  expect(idempotent.peek(0) == single(7), "intra-row idempotent coupling wins over the write");
  idempotent.write(0, RowBits{}, 3);
  expect(idempotent.peek(0) == RowBits{}, "without an aggressor transition the victim is written");

  SramModel state(8, 16, 5);
  state.write(3, RowBits{}, 0);
  state.write(6, RowBits{}, 0);
  state.inject("CFST arow=3 abit=0 vrow=6 vbit=1 state=1 value=1");
  expect(!cell(state, 6, 1), "aggressor 0, victim free");
  state.write(3, single(0), 1);
  expect(cell(state, 6, 1), "aggressor 1 forces the victim");
  state.write(6, RowBits{}, 2);
  expect(cell(state, 6, 1), "victim write overridden while the aggressor holds the state");
  state.write(3, RowBits{}, 3);
  state.write(6, RowBits{}, 4);
  expect(!cell(state, 6, 1), "victim writable once the aggressor leaves the state");

  SramModel chain(8, 16, 6);
  chain.inject("CFIN arow=0 abit=0 vrow=1 vbit=0 on=any");
  chain.inject("CFIN arow=1 abit=0 vrow=2 vbit=0 on=any");
  chain.write(0, RowBits{}, 1);
  chain.write(1, RowBits{}, 2);
  chain.write(2, RowBits{}, 3);
  chain.write(0, single(0), 4);
  expect(cell(chain, 1, 0) && !cell(chain, 2, 0), "couplings do not cascade");
}

// ADDRESS DECODER FAULTS

void test_address() {
  SramModel model(8, 16, 7);
  model.inject("ADF row=2 maps=5");
  model.write(2, single(9), 1);
  expect(model.peek(5) == single(9), "write to 2 lands in 5");
  model.write(5, single(1), 2);
  expect(model.read(2, 3) == single(1), "read of 2 returns row 5");

  SramModel also(8, 16, 8);
  also.inject("ADF row=1 also=6");
  also.write(6, RowBits{0x00F0}, 1);
  also.write(1, RowBits{0x0FF0}, 2);
  expect(also.peek(6) == RowBits{0x0FF0}, "write to 1 also writes 6");
  also.write(6, RowBits{0x00FF}, 3);
  expect(also.read(1, 4) == RowBits{0x00F0}, "read of 1 is the AND of rows 1 and 6");

  SramModel either(8, 16, 9);
  either.inject("ADF row=1 also=6 read=or");
  either.write(1, RowBits{0x0F00}, 1);
  either.write(6, RowBits{0x00FF}, 2);
  expect(either.read(1, 3) == RowBits{0x0FFF}, "read of 1 is the OR of rows 1 and 6");
}

// RETENTION AND READ DISTURB

void test_retention() {
  SramModel model(8, 16, 10);
  model.inject("RET row=3 bit=2 level=0 cycles=100", 0);
  model.write(3, ones(16), 50);
  expect(model.read(3, 150) == ones(16), "no decay at exactly T cycles");
  RowBits decayed = ones(16);
  tmb::set_row_bit(decayed, 2, false);
  expect(model.read(3, 151) == decayed, "decay after more than T cycles");
  model.write(3, ones(16), 200);
  expect(model.read(3, 250) == ones(16), "write restarts the timer");
  expect(model.read(3, 299) == ones(16), "reads do not restart the timer");
  expect(model.read(3, 301) == decayed, "decay counted from the last write");
  model.poke(3, ones(16), 400);
  model.settle(600);
  expect(cell(model, 3, 2) == false, "settle applies due decay");
}

void test_read_disturb() {
  SramModel model(8, 16, 11);
  model.inject("RDF row=4 bit=1");
  model.write(4, RowBits{}, 1);
  expect(model.read(4, 2) == single(1), "read-disturb returns the flipped value");
  expect(cell(model, 4, 1), "read-disturb flips the cell");

  SramModel deceptive(8, 16, 12);
  deceptive.inject("DRDF row=4 bit=1");
  deceptive.write(4, RowBits{}, 1);
  expect(deceptive.read(4, 2) == RowBits{}, "deceptive read returns the stored value");
  expect(deceptive.read(4, 3) == single(1), "then the cell has flipped");

  SramModel stuck(8, 16, 13);
  stuck.inject("RDF row=4 bit=1");
  stuck.inject("SA0 row=4 bit=1");
  stuck.write(4, RowBits{}, 1);
  expect(stuck.read(4, 2) == RowBits{}, "a stuck cell cannot be disturbed");
}

// TEXT FORM

void test_text() {
  const std::vector<std::string> forms = {
      "SA0 row=5 bit=3",
      "SA1 row=0 bit=145",
      "TF row=1 bit=2 fail=fall",
      "CFIN arow=1 abit=2 vrow=3 vbit=4 on=any",
      "CFID arow=1 abit=2 vrow=3 vbit=4 on=rise value=0",
      "CFST arow=1 abit=2 vrow=3 vbit=4 state=1 value=0",
      "ADF row=7 maps=9",
      "ADF row=7 also=9 read=or",
      "RET row=4 bit=5 level=1 cycles=20000",
      "RDF row=4 bit=5",
      "DRDF row=4 bit=5",
  };
  for (const std::string& form : forms) {
    expect(tmb::to_string(tmb::parse_fault(form)) == form, "round trip of '" + form + "'");
  }
  expect(tmb::to_string(tmb::parse_fault("ADF also=0x10 row=2")) == "ADF row=2 also=16 read=and",
         "keys in any order, hex numbers");
  const std::vector<std::string> bad = {"", "SA2 row=1 bit=1", "SA0 row=1", "SA0 row=1 bit=x",
                                        "TF row=1 bit=1 fail=any", "RDF row=1 bit=1 extra=2",
                                        "CFID arow=1 abit=1 vrow=2 vbit=2 on=rise value=2"};
  for (const std::string& form : bad) {
    bool threw = false;
    try {
      tmb::parse_fault(form);
    } catch (const std::invalid_argument&) {
      threw = true;
    }
    expect(threw, "refuses '" + form + "'");
  }
  SramModel model(4, 8, 1);
  bool threw = false;
  try {
    model.inject("SA0 row=4 bit=0");
  } catch (const std::out_of_range&) {
    threw = true;
  }
  expect(threw, "injection outside the array is refused");
}

}  // namespace

int main() {
  const std::vector<std::pair<std::string, std::function<void()>>> tests = {
      {"sram_plain", test_plain},         {"sram_stuck_at", test_stuck_at},
      {"sram_transition", test_transition}, {"sram_coupling", test_coupling},
      {"sram_address", test_address},     {"sram_retention", test_retention},
      {"sram_read_disturb", test_read_disturb}, {"sram_text", test_text},
  };
  int passed = 0;
  int failed = 0;
  for (const auto& test : tests) {
    const int before = failures;
    try {
      test.second();
    } catch (const std::exception& error) {
      ++failures;
      std::printf("  exception: %s\n", error.what());
    }
    const bool ok = failures == before;
    std::printf("%s %s\n", ok ? "PASS" : "FAIL", test.first.c_str());
    (ok ? passed : failed)++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
