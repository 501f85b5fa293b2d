#pragma once

#include <cstdint>

#include "sfl_ref_model.h"

namespace sfl {

// Test-side access to the slice's RAMs, through a checker module bound into
// the RAM wrappers' simulation models. Nothing here goes through a port,
// parameter or define of the slice. Every call is made between clock steps
// of a live TopTb, and works at any set count the slice is built with.
// A call returns false when the RAM, row or field does not exist.

// Decoded view of one tag way, read without changing it
struct TagView {
  bool valid = false;
  bool dirty = false;
  bool prefetched = false;
  bool reused = false;
  unsigned partition = 0;
  uint64_t line_addr = 0;  // rebuilt from tag and set
  unsigned ecc = 0;        // 0 clean, 1 correctable, 2 uncorrectable
};

// One stored data line of a way bank, decoded granule by granule
struct DataView {
  LineData data;            // corrected where correctable
  uint8_t ce_granules = 0;  // granules with a correctable error
  uint8_t ue_granules = 0;  // granules with an uncorrectable error or a poison encoding
};

namespace backdoor {

unsigned set_bits();
unsigned sets();
unsigned ways();

// PEEK
bool read_tag(unsigned set, unsigned way, TagView* view);
bool read_data(unsigned set, unsigned way, DataView* view);
// One predictor entry of one copy. ecc reads as in TagView, and value is the
// corrected reuse distance.
bool read_predictor(unsigned copy, unsigned index, unsigned* value, unsigned* ecc);

// ERROR INJECTION
// bits = 1 makes a correctable error, bits = 2 an uncorrectable one. The bits
// flipped are chosen by seed inside the word's own codeword.
bool inject_tag_error(unsigned set, unsigned way, unsigned bits, uint64_t seed = 0);
bool inject_data_error(unsigned set, unsigned way, unsigned granule, unsigned bits, uint64_t seed = 0);
// copy 0 is the lookup copy, copy 1 the training copy
bool inject_predictor_error(unsigned copy, unsigned index, unsigned bits, uint64_t seed = 0);
// The sampler rows carry no check, so the bits are flipped inside the entry
// (valid, partial tag, index, time) and read as they are.
bool inject_sampler_error(unsigned sampled_set, unsigned entry, unsigned bits, uint64_t seed = 0);
// Replacement-state RAM, where it carries a check; false where it does not
bool inject_repl_error(unsigned set, unsigned bits, uint64_t seed = 0);

// WRITE COUNTS
// Writes of the sampler rows, or of one predictor copy (training and sweep),
// since time zero. False where the RAM does not exist.
bool sampler_writes(uint64_t* count);
bool predictor_writes(unsigned copy, uint64_t* count);

// Stuck bits in one tag way: the bits are flipped at once and again after
// every write of the way's word, until cleared
bool stick_tag_bits(unsigned set, unsigned way, unsigned bits, uint64_t seed = 0);
void clear_stuck_bits();

}  // namespace backdoor
}  // namespace sfl
