#pragma once

#include "env.h"

void test_encode_case(Env& env);
void test_encode_hostile(Env& env);
void test_encode_bounds(Env& env);
void test_encode_cpl_hold(Env& env);
void test_encode_invalid(Env& env);
void test_encode_err_read(Env& env);
void test_encode_err_write(Env& env);
void test_encode_reset(Env& env);
void test_encode_mix(Env& env);
void test_encode_loop(Env& env);
void test_encode_cycles(Env& env);
void test_dr1_all_rings(Env& env);
void test_gate(Env& env);
