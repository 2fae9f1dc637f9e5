=========================
Vieste-DDRC documentation
=========================

The documents of the controller are listed below.

- `Interface specification <interface.rst>`_: ports, registers, behaviour,
  timing and the latency bound. The register tables are in
  `registers.rst <registers.rst>`_, which it includes.
- `Microarchitecture <architecture.rst>`_: units, pipelines and budgets.
- `Design review <design_review.rst>`_: review findings, fixes and the tests
  that cover them.
- `Known issues <known_issues.rst>`_: failing tests, missed targets and
  features not yet built.
