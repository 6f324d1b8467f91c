// ----------------------------------------------------------------------------
// tests_march.h : transparent and boot March top-level tests
// ----------------------------------------------------------------------------

#pragma once

#include <string>

class Bench;

// Runs the named March test on a bench that has not been reset yet. Returns
// false when the name is not one of these tests. A failure throws
// std::runtime_error, as in the other top-level tests, and status is set to
// zero when the test body returns.
bool march_test(const std::string& name, Bench& bench, int& status);
