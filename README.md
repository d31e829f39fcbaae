# Morganite-HN

Home-node slice with an inclusive snoop filter for a 16-cluster server die.
The design is being brought up; this file lists only what works.
