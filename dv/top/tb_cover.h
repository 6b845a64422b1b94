// Cover point tallies
#pragma once
#include <cstdint>
#include <string>
#include <vector>

#include "../model/bw_model.h"

namespace tb {

class Harness;

// Count a point reached by a test; a count of 0 only names it
void cover_hit(const std::string& name, uint64_t count = 1);

// A point name of three parts, in lower case with spaces as underscores
std::string cover_name(const std::string& group, const std::string& item, const std::string& what);

// Match one egress message in the model and count the points it reaches
bool cover_match(Harness& h, const bw::Msg& msg, std::string* why);

// Record as the model takes it, and a CMD write before the model takes it
void cover_record(const std::vector<bw::Beat>& beats);
void cover_command(const bw::Model& model, uint32_t value);

// Print every tally, one line each, for the coverage report
void cover_print();

}  // namespace tb
