#pragma once

#include "env.h"

void load_polar_jobs(Env& env);
void grant_polar(Env& env, Job& job);
void check_polar(Env& env, Job& job, const Completion& completion);

void test_pdec_case(Env& env);
void test_pdec_hostile(Env& env);
void test_pdec_crc_fail(Env& env);
void test_pdec_invalid(Env& env);
void test_pdec_err_llr_read(Env& env);
void test_pdec_err_payload_write(Env& env);
void test_pdec_reset_mid(Env& env);
void test_pdec_mix(Env& env);
