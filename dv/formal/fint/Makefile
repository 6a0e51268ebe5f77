ROOT := $(abspath ../../..)
NAME := fint
TASKS := prove ends cover

include ../lemma.mk
