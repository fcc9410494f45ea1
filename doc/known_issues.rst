Known issues
============

Each line names a failing test, a missed target or a feature not yet built, with its reason.
The test runner reads the lines that start with "- test" and does not fail CI on them.

Tests
-----

Targets
-------

Features not yet built
----------------------
