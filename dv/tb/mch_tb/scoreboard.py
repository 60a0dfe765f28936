"""Checks every response against the reference model."""

import logging
from collections import Counter, defaultdict

from .host_fields import Op, Status


class ScoreboardError(AssertionError):
    pass


class Scoreboard:
    def __init__(self, model, fail_fast=True, log=None):
        self.model = model
        self.fail_fast = fail_fast
        self.log = log or logging.getLogger("cocotb.mch.scoreboard")
        self.outstanding = {}
        self.errors = []
        self.listeners = []
        self.accepted = 0
        self.answered = 0
        self.status_count = defaultdict(int)
        self.channel_count = defaultdict(int)
        self.cover = Counter()

    def error(self, text):
        self.errors.append(text)
        self.log.error(text)
        if self.fail_fast:
            raise ScoreboardError(text)

    # Events from the host link

    def accept(self, request, port, cycle):
        key = (request.host, request.tag)
        if key in self.outstanding:
            self.error(f"tag reused while outstanding: {request}")
            return
        expectation = self.model.accept(request, port, cycle)
        self.outstanding[key] = expectation
        self.accepted += 1
        if expectation.reason:
            self.cover[f"error: {expectation.reason}"] += 1
        if request.poison and request.is_write:
            self.cover[f"poisoned {Op(request.opcode).name}"] += 1

    def response(self, port, kind, fields, line, cycle):
        key = (fields.host, fields.tag)
        self.channel_count[(port, kind)] += 1
        expectation = self.outstanding.pop(key, None)
        if expectation is None:
            self.error(f"cycle {cycle}: {kind} response on port {port} ({fields}) "
                       "matches no outstanding request")
            return
        self.answered += 1
        try:
            self.status_count[Status(fields.status).name] += 1
        except ValueError:
            self.status_count[fields.status] += 1
        request = expectation.request
        self.cover[f"{Op(request.opcode).name} answered {self._status_name(fields.status)}"] += 1
        concurrent = self.model.concurrent_reads
        problems = self.model.respond(expectation, port, kind, fields.status, line, cycle)
        if self.model.concurrent_reads != concurrent:
            self.cover["read racing a write of another host"] += 1
        for listener in self.listeners:
            listener(request)
        if problems:
            history = self.model.describe_line(request.addr)
            for problem in problems:
                self.error(f"cycle {cycle}: {request}: {problem}\n{history}")

    @staticmethod
    def _status_name(status):
        try:
            return Status(status).name
        except ValueError:
            return str(status)

    def reset(self, cycle):
        self.outstanding.clear()
        self.model.reset(cycle)

    # End of test

    def outstanding_requests(self):
        return [expectation.request for expectation in self.outstanding.values()]

    def check_drained(self):
        if self.outstanding:
            missing = self.outstanding_requests()
            listed = "; ".join(str(request) for request in missing[:5])
            self.error(f"{len(missing)} accepted requests never answered: {listed}")

    def add_dimm_errors(self, dimms):
        for dimm in dimms:
            for text in list(getattr(dimm, "errors", [])):
                self.errors.append(f"subchannel {getattr(dimm, 'index', '?')}: {text}")

    def raise_if_errors(self):
        if self.errors:
            shown = "\n".join(self.errors[:10])
            raise ScoreboardError(f"{len(self.errors)} errors, first ones:\n{shown}")
