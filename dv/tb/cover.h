#pragma once

#include "env.h"

void test_cpl_window(Env& env);
void test_all_slots(Env& env);
