#pragma once

#include "harness.h"

// --satp-race: satp_i takes a written value between the delivery of the write and its
// context-change redirect, while a walk request waits for tlb_req_ready_i across the change
enum class SatpRace { off, early, redirect };

void walk_race_configure(SatpRace mode, const std::vector<LogEntry> &log, std::mt19937 &rng);
void walk_race_reset();
void walk_race_drive(Ports &ports, uint64_t cycle, L2Tlb &tlb, size_t next_log);
void walk_race_observe(const Ports &ports, uint64_t cycle);
void walk_race_satp_delivered(uint64_t value);
void walk_race_redirect(uint64_t cycle, unsigned cause);
uint64_t walk_race_count();

// walks accepted under another context than their request's, whose results the ITLB must not keep
void walk_context_reset();
void walk_context_walk(uint64_t cycle, uint64_t vpn, unsigned request_asid, uint64_t satp, const WalkResult &result);
std::string walk_context_delivered(uint64_t pc, uint64_t last_byte, uint64_t satp, unsigned priv);
