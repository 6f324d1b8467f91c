// ----------------------------------------------------------------------------
// tests_cover.h : held reports, passed-over pairs, cut and waiting chains
// ----------------------------------------------------------------------------

#pragma once

#include <string>

class Bench;

// Runs the named test on a bench that has not been reset yet, as
// march_test does. Returns false when the name is not one of these tests.
bool cover_test(const std::string& name, Bench& bench, int& status);
