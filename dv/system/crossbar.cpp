#include "crossbar.h"

#include <algorithm>

#include "Vbxw_system_tb.h"
#include "log.h"

Crossbar::Crossbar(Rng& rng) : rng_(rng) { reset(); }

void Crossbar::reset() {
  for (Link& link : links_) link = Link{};
  for (auto& sectors : hinted_) sectors.clear();
}

void Crossbar::check_victim_fill(int l1, const Request& request) {
  uint64_t sector = sector_of(request.addr);
  auto found = hinted_[l1].find(sector);
  if (found != hinted_[l1].end()) {
    for (const Hinted& copy : found->second)
      if (copy.epoch == request.epoch &&
          std::equal(copy.data.b, copy.data.b + kSectorBytes, request.data.b))
        return;
  }
  ERROR("l1 %d: victim fill of sector %llx with epoch %llu matches no hinted read delivered to it (%zu delivered)",
        l1, (unsigned long long)sector, (unsigned long long)request.epoch,
        found == hinted_[l1].end() ? size_t{0} : found->second.size());
}

uint64_t Crossbar::ready_time(int slice, uint64_t cycle) {
  const LinkDelay& range = delay[slice];
  int low = range.min < 1 ? 1 : range.min;
  return cycle + static_cast<uint64_t>(rng_.range(low, range.max < low ? low : range.max));
}

void Crossbar::drive(std::array<LinkSide, kLinks>& l1, Vbxw_system_tb* top, uint64_t cycle) {
  for (int k = 0; k < kNumL1; k++) {
    for (int j = 0; j < kSlices; j++) {
      Link& link = links_[link_of(k, j)];
      LinkSide& side = l1[link_of(k, j)];
      int port = slice_port_of(j, k);

      // toward the l1
      link.req_ready = !hold_l1_req[link_of(k, j)] && static_cast<int>(link.req.items.size()) < depth;
      side.req_ready = link.req_ready;
      link.rsp_valid = !hold_l1_rsp[link_of(k, j)] && link.rsp.head_ready(cycle);
      side.rsp_valid = link.rsp_valid;
      side.rsp = link.rsp_valid ? link.rsp.items.front().bits : Bits{};
      side.inv_valid = link.inv.head_ready(cycle);
      side.inv = side.inv_valid ? link.inv.items.front().bits : Bits{};

      // toward the slice
      link.slice_req_valid = link.req.head_ready(cycle);
      top->slice_req_valid_i[port] = link.slice_req_valid;
      to_port(link.slice_req_valid ? link.req.items.front().bits : Bits{}, top->slice_req_i[port]);
      link.slice_rsp_ready = !hold_slice_rsp[link_of(k, j)] && static_cast<int>(link.rsp.items.size()) < depth;
      top->slice_rsp_ready_i[port] = link.slice_rsp_ready;
      top->slice_inv_credit_i[port] = link.credit.head_ready(cycle);
      bool ack = link.ack.head_ready(cycle);
      top->slice_ack_valid_i[port] = ack;
      to_port(ack ? link.ack.items.front().bits : Bits{}, top->slice_ack_i[port]);
    }
  }
}

void Crossbar::sample(std::array<LinkSide, kLinks>& l1, Vbxw_system_tb* top, uint64_t cycle) {
  for (int k = 0; k < kNumL1; k++) {
    for (int j = 0; j < kSlices; j++) {
      Link& link = links_[link_of(k, j)];
      LinkSide& side = l1[link_of(k, j)];
      int port = slice_port_of(j, k);

      // l1 request
      if (side.req_valid) {
        if (link.req_waiting && side.req.w != link.req_waiting_bits.w)
          ERROR("l1 %d port %d: request changed while it waited for req_ready_i", k, j);
        if (link.req_ready) {
          Request request = decode_request(side.req);
          requests++;
          if (request.kind == kReqVictimFill) {
            victim_fills++;
            if (request.epoch + 2 <= epoch[j]) old_victim_fills++;
            check_victim_fill(k, request);
          }
          if (request.sm != k)
            ERROR("l1 %d port %d: request sm field %d, expected the port index %d", k, j, request.sm, k);
          if (slice_of(line_of(request.addr)) != j)
            ERROR("l1 %d port %d: %s of line %llx, which belongs to slice %d", k, j, req_kind_name(request.kind),
                  (unsigned long long)line_of(request.addr), slice_of(line_of(request.addr)));
          if (link.tags.count(request.tag))
            ERROR("l1 %d port %d: tag %d reused while its request from @%llu is outstanding", k, j, request.tag,
                  (unsigned long long)link.tags[request.tag].first);
          link.tags[request.tag] = {cycle, request};
          DEBUG("l1 %d port %d: %s tag %d of %llx scope %d", k, j, req_kind_name(request.kind), request.tag,
                (unsigned long long)request.addr, request.scope);
          int first_tag = request.kind == kReqRead ? 0 : request.kind == kReqVictimFill ? 64 : 32;
          int last_tag = request.kind == kReqVictimFill ? 67 : first_tag + 31;
          if (request.tag < first_tag || request.tag > last_tag)
            ERROR("l1 %d port %d: %s with tag %d, outside its range %d to %d", k, j, req_kind_name(request.kind),
                  request.tag, first_tag, last_tag);
          for (int other = 0; other < kSlices; other++)
            if (other != j && links_[link_of(k, other)].tags.count(request.tag))
              ERROR("l1 %d port %d: tag %d is also outstanding on port %d", k, j, request.tag, other);
          link.req.push(side.req, ready_time(j, cycle));
          link.req_waiting = false;
        } else {
          link.req_waiting = true;
          link.req_waiting_bits = side.req;
        }
      } else if (link.req_waiting) {
        ERROR("l1 %d port %d: req_valid_o dropped before req_ready_i", k, j);
        link.req_waiting = false;
      }

      // response to the l1
      if (link.rsp_valid && side.rsp_ready) {
        Response response = decode_response(link.rsp.items.front().bits);
        link.rsp.items.pop_front();
        auto found = link.tags.find(response.tag);
        if (found == link.tags.end()) {
          ERROR("l1 %d port %d: response with tag %d, which no outstanding request carries", k, j, response.tag);
        } else {
          const Request& request = found->second.second;
          DEBUG("l1 %d port %d: %s tag %d of %llx, status %d tracked %d hint %d", k, j, rsp_kind_name(response.kind),
                response.tag, (unsigned long long)request.addr, response.status, response.tracked, response.hint);
          bool late = response.hint && response.epoch + 2 <= epoch[j];
          if (late) late_hinted++;
          if (request.kind == kReqRead && response.status == kStatusOk && response.hint && !late) {
            auto& copies = hinted_[k][sector_of(request.addr)];
            copies.push_back({response.epoch, response.data});
            if (copies.size() > 8) copies.pop_front();
          }
          link.tags.erase(found);
        }
      }

      // credit and acknowledge from the l1, before this cycle's invalidation arrives
      if (side.credit) {
        credits++;
        link.returned++;
        if (link.returned > link.delivered)
          ERROR("l1 %d port %d: %llu credits returned for %llu invalidations received", k, j,
                (unsigned long long)link.returned, (unsigned long long)link.delivered);
        if (link.credit_due.empty() || link.credit_due.front() != cycle)
          ERROR("l1 %d port %d: credit returned in a cycle that follows no acknowledge", k, j);
        else
          link.credit_due.pop_front();
        link.credit.push(Bits{}, ready_time(j, cycle));
      }
      if (!link.credit_due.empty() && link.credit_due.front() < cycle) {
        ERROR("l1 %d port %d: no credit in the cycle after an acknowledge", k, j);
        link.credit_due.pop_front();
      }
      if (side.ack_valid) {
        int job = static_cast<int>(side.ack.get(0, kJobIdWidth));
        acks++;
        link.acked++;
        auto found = link.jobs.find(job);
        if (found == link.jobs.end() || found->second == 0) {
          ERROR("l1 %d port %d: acknowledge of job %d, which has no unacknowledged invalidation", k, j, job);
        } else {
          if (--found->second == 0) link.jobs.erase(found);
          if (link.unacked.front().first != job)
            ERROR("l1 %d port %d: acknowledge of job %d ahead of job %d, which arrived first", k, j, job,
                  link.unacked.front().first);
          for (auto entry = link.unacked.begin(); entry != link.unacked.end(); ++entry)
            if (entry->first == job) {
              link.unacked.erase(entry);
              break;
            }
        }
        link.credit_due.push_back(cycle + 1);
        link.ack.push(side.ack, ready_time(j, cycle));
      }

      // invalidation handed to the l1
      if (link.inv.head_ready(cycle)) {
        Invalidation inv = decode_invalidation(link.inv.items.front().bits);
        link.inv.items.pop_front();
        link.delivered++;
        link.jobs[inv.job]++;
        link.unacked.push_back({inv.job, cycle});
        DEBUG("l1 %d port %d: invalidation of line %llx job %d", k, j, (unsigned long long)inv.line, inv.job);
        invalidations++;
      }
      if (!link.unacked.empty() && cycle - link.unacked.front().second == ack_limit)
        ERROR("l1 %d port %d: invalidation of job %d that arrived @%llu still unacknowledged after %llu cycles", k,
              j, link.unacked.front().first, (unsigned long long)link.unacked.front().second,
              (unsigned long long)ack_limit);

      // slice side
      if (link.slice_req_valid && top->slice_req_ready_o[port]) link.req.items.pop_front();
      if (top->slice_rsp_valid_o[port] && link.slice_rsp_ready) {
        Bits bits = from_port(top->slice_rsp_o[port]);
        Response response = decode_response(bits);
        if (response.kind == kRspReadData && response.status == kStatusOk) {
          if (response.tracked) tracked_reads[j]++;
          if (response.hint) hinted_reads[j]++;
        }
        link.rsp.push(bits, ready_time(j, cycle));
      }
      if (top->slice_inv_valid_o[port]) link.inv.push(from_port(top->slice_inv_o[port]), ready_time(j, cycle));
      if (link.credit.head_ready(cycle)) link.credit.items.pop_front();
      if (link.ack.head_ready(cycle)) link.ack.items.pop_front();
    }
  }
}

bool Crossbar::quiet() const {
  for (const Link& link : links_) {
    if (!link.req.items.empty() || !link.rsp.items.empty() || !link.inv.items.empty() ||
        !link.credit.items.empty() || !link.ack.items.empty())
      return false;
    if (!link.tags.empty() || !link.jobs.empty() || link.returned != link.delivered || !link.credit_due.empty())
      return false;
  }
  return true;
}

void Crossbar::report_busy() const {
  for (int k = 0; k < kNumL1; k++) {
    for (int j = 0; j < kSlices; j++) {
      const Link& link = links_[link_of(k, j)];
      if (!link.tags.empty())
        INFO("l1 %d port %d: %zu requests outstanding, oldest tag %d from @%llu", k, j, link.tags.size(),
             link.tags.begin()->first, (unsigned long long)link.tags.begin()->second.first);
      if (!link.jobs.empty())
        INFO("l1 %d port %d: invalidation of job %d not acknowledged", k, j, link.jobs.begin()->first);
      if (link.returned != link.delivered)
        INFO("l1 %d port %d: %llu credits returned for %llu invalidations", k, j, (unsigned long long)link.returned,
             (unsigned long long)link.delivered);
      if (!link.req.items.empty() || !link.rsp.items.empty() || !link.inv.items.empty())
        INFO("l1 %d port %d: crossbar holds %zu requests, %zu responses, %zu invalidations", k, j,
             link.req.items.size(), link.rsp.items.size(), link.inv.items.size());
    }
  }
}

void Crossbar::check_drained() const {
  for (int k = 0; k < kNumL1; k++) {
    for (int j = 0; j < kSlices; j++) {
      const Link& link = links_[link_of(k, j)];
      if (!link.tags.empty())
        ERROR("l1 %d port %d: %zu slice requests never answered", k, j, link.tags.size());
      if (!link.jobs.empty())
        ERROR("l1 %d port %d: invalidations never acknowledged", k, j);
      if (link.returned != link.delivered)
        ERROR("l1 %d port %d: %llu credits returned for %llu invalidations at the end", k, j,
              (unsigned long long)link.returned, (unsigned long long)link.delivered);
    }
  }
}
